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
- Urgent ring-control frames (link-down reports, topology changes marked open, urgent test frames) cut the data frame in progress on their port, which is sent again from its head cell if its port still forwards and has not been flushed. Drop windows discard data frames that a neighbour started before it purged.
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
| 64-byte frames, every external port, unicast permutation | 148,794 to 148,819 frames/s per port, no drops | 148,810 frames/s, no drops | `make run-top-tb_single_linerate_s1` |
| 1518-byte frames, same permutation | 8,127 frames/s per port, no drops | 8,127 frames/s | `make run-top-tb_single_linerate_s1` |
| Worst setup slack, core clock 64 MHz, slow corner | +0.97 ns | ≥ 0 | `make synth` |
| Worst setup slack, RMII clocks 50 MHz, slow corner | +5.72 ns | ≥ 0 | `make synth` |
| Cells (registers) | 83,886 (17,577) | | `make synth` |
| Area, standard cells and 15 SRAM macros | 1.48 mm² + 3.48 mm² | | `make synth` |
| Mutants killed or proved equivalent | 27 of 29, 2 waived | 30 drawn, at most 2 waived | `make mutants` |
| Ring protocol model, three stations, one link event, one fault and a data frame | 544,712 states, no error | no error | `make model` |
| Ring protocol model, three stations, three link events | 2,235,362 states, no error | no error | `make model` |

The line-rate figures come from the SFD times in the PHY captures. Each PHY runs its own clock a few ppm away from the others, so a port's rate sits slightly above or below the nominal figure. The synthesis figures are the synthesis tool's own setup timing of the netlist with ideal clocks and wire loads by fan-out, before any layout. Its estimate of the layout leaves only 0.06 ns on the core clock, on the path from `paddr_i` to `prdata_o`. Hold is not timed there, and place and route has not been run.

## Known issues

- The ring engine is not built. Ports 0 and 1 take their state from `RegPortState`, source 5 (its frame generator) has no writer, and the ring protocol rules in the specification, the ring targets and the ring corner cases are not implemented or tested. The Murphi model of the protocol is in `model/` and runs outside CI with `make model`, which needs the Debian package rumur. It covers one link event with the data frame, and three link events without it; a size with two link events and the data frame did not finish within five minutes, and [model/README.rst](model/README.rst) lists what it leaves out.
- The urgent abort of a data frame by a ring-control frame, and its resend, are not built.
- The interrupt causes of the ring engine (ring state change, test-frame loss, another manager) are never set, because the ring engine is not built.
- The C register header is regenerated by hand with `dv/scripts/gen_header.py`, and the `header` unit test compares a hand-kept list of constants, so a new register constant that is not added to that list goes unchecked.
- The purge at dequeue is exact only while fewer than 16 flushes of a port fall between a frame's lookup and its enqueue. This normally takes about ten cycles against at least 32 for 16 register flushes, but no hardware bound enforces it.
- The mutant table holds 29 rows, not 30: row M06 left it because its line in the register file was rewritten, and no replacement row has been drawn yet.
- Place and route, line and branch coverage, and formal proofs of the design's properties have not been run. The only formal runs are the equivalence proofs of four mutants.
