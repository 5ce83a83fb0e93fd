# Lepel-RSW

Lepel-RSW is a five-port 100 Mbps managed ring switch for vehicle control networks, written in SystemVerilog for IHP SG13G2. Four ports are RMII MACs (two close the vehicle ring, two feed local devices) and the fifth is an AXI4-Stream port to the vehicle CPU. Management is APB4. Frames are stored once in a 64 KiB shared cell buffer and forwarded by a 2,048-entry learning table.

```
            +---------------------------------------------------------------------+
 RMII 0..3  |  lrs_mac x4 --+                                  +-- lrs_mac x4     |  RMII 0..3
 <--------->|               +--> lrs_ingress x6 --> lrs_buf <--+                  |<--------->
            |  lrs_cpu_tx --+        |             (16384x32)  +-- lrs_egress x5  |
 s_axis --->|  lrs_ring_tx -+        v                         |        |         |
            |       ^       lrs_classifier --> lrs_qm ---------+    lrs_cpu_rx    |---> m_axis
            |       |         |    |     (free list, chains,        (4096x32)     |
            |    lrs_ring <---+    |      references)                             |
            | (manager, client,    v                                              |
 APB4 <---->|  drop windows)    lrs_fdb (4 x 512 x 64)                            |
 irq_o <----|  lrs_regs     port states of 0 and 1, flushes                       |
            +---------------------------------------------------------------------+
```

The design is described in [doc/architecture.rst](doc/architecture.rst), the pins and registers in [doc/interface.rst](doc/interface.rst), the review findings in [doc/design_review.rst](doc/design_review.rst) and the tests in [doc/testplan.rst](doc/testplan.rst).

## Features

- Four 100 Mbps full-duplex RMII MACs: preamble and SFD, FCS check and generation, padding, runt, oversize and alignment checks, sender abort detection, RX_ER, SFD timestamps corrected to the pins, saturating counters for every frame class.
- Store-and-forward switching through 512 cells of 128 bytes, with reference-counted multicast, eight cells held back for ring-control frames, and truncation with a counted drop when the buffer is full.
- Forwarding database of 2,048 entries in four SRAM ways: learning at the end of each frame, full-set refusal, static entries, software add, delete and read, aging with a programmable period, flush by port through epochs with a background scrub.
- Four data queues per port with strict priority and per-queue tail-drop thresholds, plus a ring-control queue on the ring ports. Frames for ports that are not forwarding, or that were flushed since their lookup, are discarded at dequeue.
- VLAN PCP to queue mapping, port default priority, ring-control frame recognition and relay on clients, 64-bin multicast hash filter for the CPU port, promiscuous mode.
- Hardware ring engine, manager or client by register: test frames on both ring ports every 50 µs to 20 ms carrying sequence, ring state, topology-change sequence and the MAC's transmit timestamp; loss detection over both ports and per direction with a threshold of 2 to 8, urgent test rounds after a miss; link-down and link-up reports; repeated topology changes that flush and purge the ring ports; held ports and their release rules; one-way loss; a second manager; round-trip time per direction (last, minimum, maximum).
- Urgent ring-control frames (link-down reports, topology changes marked open, urgent test frames) cut the data frame in progress on their port, and a newer test frame cuts an older one being sent, which is sent again from its head cell if its port still forwards and has not been flushed. Drop windows discard data frames that a neighbour started before it purged.
- CPU transmit on `s_axis` (looked up, or directed by `tuser`). CPU receive through a 16 KiB paged receive ring streamed on `m_axis`, header first, with overflow dropping and counting whole frames so that a slow CPU never holds the shared buffer.
- Interrupt status (write one to clear) and mask, with `irq_o`, for frames stored, CPU transmit errors, ring overflow, counter saturation, ring state changes, test-frame loss, another manager and link changes.
- APB4 register file with read data taken in the setup phase and PSLVERR on unmapped addresses, and a generated C register header, [sw/lrs_regs.h](sw/lrs_regs.h), whose every constant is checked against the RTL register package by the `header` unit test, and which `make test` regenerates and compares.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make -j"$(nproc)" lint elab test formal mutants
```

`lint` runs Verilator `-Wall` and slang on the shipped build. `elab` checks the whole design for latches, combinational loops and undriven or multiply driven nets. `test` runs the unit testbenches and every top-level test of [dv/tests/tests.list](dv/tests/tests.list) in both simulators, and decodes every PHY capture with tshark. `formal` proves the FDB flush, the ring-control queue rules, the queue manager's cells (bounded) and the manager's single blocking port with SymbiYosys, as listed in [dv/formal/README.rst](dv/formal/README.rst). `mutants` applies the one-line faults of [dv/mutants/mutants.tsv](dv/mutants/mutants.tsv) to copies of the RTL and runs each against its test, and proves the equivalent survivors. `make synth` synthesizes and times the full design. The simulator, synthesis, layout and equivalence tools, with their versions and commands, are described in [tools/](tools/README.rst). `.ci/run` installs tshark, zlib and scapy before it calls the test command. scapy 2.8.0 comes from PyPI and is used only by `dv/scripts/make_cases.py`, which generated the directed frames in `dv/tests/cases/`.

## Results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Cable cut to the manager's opening, P = 100 µs, N = 3, link indication 1.1 ms late, 1518-byte frames on every ring link, worst of 4 cut instants | 232.7 µs (232.6 to 232.7 over both seeds in both simulators) | ≤ 320 µs | `make run-top-tb_ring_ring_cut_timing_s1` |
| Client link-down to the opening change reaching every switch, 1518-byte frames on every ring link, worst of 4 cables | 33.6 µs (33.6 to 33.9 over both seeds in both simulators) | ≤ 200 µs | `make run-top-tb_ring_ring_link_down_heal_s1` |
| Ring round trip against the testbench's SFD-to-SFD measurement, 24 samples, 4 sets of cable delays | 0.64 core cycles worst (0.84 worst over both seeds in both simulators) | ±2 core cycles | `make run-top-tb_ring_ring_rtt_s1` |
| 64-byte frames, every external port, unicast permutation | 148,794 to 148,819 frames/s per port, no drops | 148,810 frames/s, no drops | `make run-top-tb_single_linerate_s1` |
| 1518-byte frames, same permutation | 8,127 frames/s per port, no drops | 8,127 frames/s | `make run-top-tb_single_linerate_s1` |
| Worst setup slack, core clock 64 MHz, slow corner | +1.48 ns (+1.28 ns by the layout estimate) | ≥ 0 | `make synth` |
| Worst setup slack, RMII clocks 50 MHz, slow corner | +5.72 ns | ≥ 0 | `make synth` |
| Cells (registers) | 104,170 (21,266) | | `make synth` |
| Area, standard cells and 15 SRAM macros | 1.81 mm² + 3.48 mm² | | `make synth` |
| Mutants killed or proved equivalent | 28 of 30 (23 killed, 5 equivalent), 2 waived | 30 drawn, at most 2 waived | `make mutants` |
| Formal properties | 13 proved, 2 bounded to depth 20 | every property proved or bounded with its depth | `make formal` |
| Ring protocol model, three stations, one link event, one fault and a data frame | 2,039,966 states, no error | no error | `make model` |
| Ring protocol model, three stations, two link events and a manager restart | 2,886,458 states, no error | no error | `make model` |

The ring figures are the testbench's own measurements at the pins: the cut is the instant both directions of the cable stop carrying frames, and the opening is the SFD of the topology change marked open at the manager's pins, which is urgent and leaves at once after the decision. The line-rate figures come from the SFD times in the PHY captures. Each PHY runs its own clock a few ppm away from the others, so a port's rate sits slightly above or below the nominal figure. The synthesis figures are the synthesis tool's own setup timing of the netlist with ideal clocks and wire loads by fan-out, before any layout, and its estimate of the layout. Hold is not timed there, and place and route has not been run.

## Known issues

- The Murphi model in `model/` follows the specification, but at small sizes: a manager and two clients, one link event with one fault and the data frame, or two link events and a manager restart. [model/README.rst](model/README.rst) lists what it leaves out (among them three link events, a second manager and more than two clients). Of its 25 deliberate faults, 12 are caught and 13 run for 120 s on one thread without a counterexample. It runs outside CI with `make model`, which needs the Debian package rumur.
- When the first copy of a topology change marked open is lost (a bit error, or a one-way fault not yet found), a data frame that the neighbour queued before the change can come back to its source once through the secondary, before a repeat purges the neighbour. The specification accepts this, because drop windows held over all R repeats would stop the ring's data traffic for R × S µs after every change.
- A manager that is disabled and enabled again relies on software to keep it disabled for at least 150 µs per switch in the ring. An older test frame that is still on the ring after the enable would otherwise act as a newer topology change at a client and release a held port.
- A ring link that fails silently (frames lost, links up) and is repaired without its links ever dropping leaves an open ring looped until the next test round returns and the manager blocks its secondary, up to one interval plus the round trip. The specification has no rule that prevents it, and `ring_one_way_second_break` stops its port watcher over such a repair.
- At P = 50 µs the fast profile has little margin. In `ring_false_open_fast` under full-size unicast traffic the urgent round trip on the four-switch ring reached 34.2 µs against the 60 µs wait, and 51 test frames of normal rounds were lost in 1.5 ms (Verilator runs of both seeds under `make coverage`). The ring stayed closed in both.
- A closed manager answers every repeat of a link-up report with a new closing topology change, sent R times, so `ring_lost_changes` sees five closing changes where three would do.
- A client port held for more than 32,768 rounds compares its noted test sequence across a wrap and can misjudge a release round.
- A frame that would replace another in a ring-control queue during the few cycles in which the previously replaced frame is being released is refused as a tail drop. The specification states it, and only an engine frame that meets a relayed one can meet it. An engine test frame refused this way counts its direction as lost for that round. A second victim register per place would remove the window.
- A few rules of the specification's ring engine section are checked by no test: that no report is taken as stale once 16,384 rounds have passed, a return and a report in the same cycle (reached only by the unit testbench's random runs), a second return that asks for another urgent round, that CPU frames never hold a drop window, and that a manager holds its windows while its decided change waits for the generator. Identical report copies queued behind each other are checked only in the ring engine's unit testbench, because they need a repeat and a link failure in the same core cycle.
- Verilator builds the top-level harnesses' test code without optimisation (`dv/tb/vl_testbench.mk`), because every test task is inlined into one coroutine that the C++ compiler otherwise takes many minutes to optimise. The `tb_ring` build still takes about four minutes.
- The queue manager's formal properties are bounded to depth 20 at four cells, and only the manager side of the ring engine has a formal property. Liveness is not proved.
- Mutant M32 (reset value of the MAC's Gray time sample) and M20 are waived with their reasons in `dv/mutants/resolved.tsv`.
- `make coverage` (Verilator line and branch coverage of every unit and top-level run, with its exclusions and 25 cover points of the test plan) is not in the CI command yet. It runs every Verilator test a second time with coverage on, which takes the CI run past its half-hour aim, and reusing the test runs needs a change to the Verilator run rules that has not been made. A full run on the tree of commit 26978a0, before the later egress and ring engine changes, gave 99.3% of lines and 98.1% of branches against 90%, and a second run hit 23 of the 25 cover points, as [dv/coverage/README.rst](dv/coverage/README.rst) describes. It was not run to the end on the final tree. Place and route has not been run.
