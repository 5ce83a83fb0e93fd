# Lepel-RSW

Lepel-RSW is a five-port 100 Mbps managed ring switch for vehicle control networks, written in SystemVerilog for IHP SG13G2. This is release 1.0 (`RegVersion` reads 0x0001_0000). Four ports are RMII MACs (two close the vehicle ring, two feed local devices) and the fifth is an AXI4-Stream port to the vehicle CPU. Management is APB4. Frames are stored once in a 64 KiB shared cell buffer and forwarded by a 2,048-entry learning table.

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
- Hardware ring engine, manager or client by register: test frames on both ring ports every 50 µs to 20 ms carrying sequence, ring state, topology-change sequence and the MAC's transmit timestamp; loss detection over both ports and per direction with a threshold of 2 to 8, urgent test rounds after a miss; the manager opens only at a ring port known to be Disabled, and test-frame loss puts it into a loss state whose locate rounds ask the clients to report their Disabled ports; link-down and link-up reports; repeated topology changes that flush and purge the ring ports; held ports and their release rules, a release only while a port is known to be Disabled, and a closing that releases a held port only when its closing round, carried in every test frame and topology change, is newer than the port's note; one-way loss; a second manager; round-trip time per direction (last, minimum, maximum); a restart hold that keeps a manager from starting until the ring has been quiet for `RegRingHold` µs (2,400 by default, for a ring of 16 switches) after a disable or core reset; a closed manager answers each link-up report once; a held client port is released safely however long it is held; a client enabled on a running ring takes its sequences from its first test frame, and the link-down reports it sends before that frame are flagged and taken as current.
- Urgent ring-control frames (link-down reports, topology changes marked open, urgent test frames) cut the data frame in progress on their port, which is sent again from its head cell if its port still forwards and has not been flushed, and a newer test frame cuts an older one being sent. Each ring-control place keeps two replaced frames for release, so a replacement is never refused in the switch, and the ring engine's own frame keeps its place from the moment the generator takes it until it is queued. Drop windows discard data frames that a neighbour started before it purged, and each stays open until the neighbour has shown in a continuity frame, a topology change or a test frame that it took the change, so a lost copy of a change never lets a frame come back round.
- Link continuity on the ring ports: each ring port sends a continuity frame, which carries the switch's topology-change sequence, after 10 µs with nothing to send and after every flush, and a port that receives nothing for 30 µs, or two bad frames in a row, or a continuity frame flagged by a neighbour that hears nothing, is taken as failed at both ends of its link, exactly as if its link had gone down. A ring link that stops carrying frames with its PHY links up is therefore reported within about 30 µs and comes back held.
- CPU transmit on `s_axis` (looked up, or directed by `tuser`). CPU receive through a 16 KiB paged receive ring streamed on `m_axis`, header first, with overflow dropping and counting whole frames so that a slow CPU never holds the shared buffer.
- Interrupt status (write one to clear) and mask, with `irq_o`, for frames stored, CPU transmit errors, ring overflow, counter saturation, ring state changes, test-frame loss, another manager and link changes.
- APB4 register file with read data taken in the setup phase and PSLVERR on unmapped addresses, and a generated C register header, [sw/lrs_regs.h](sw/lrs_regs.h), whose every constant is checked against the RTL register package by the `header` unit test, and which `make test` regenerates and compares.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make -j"$(nproc)" lint elab test coverage formal mutants
```

`lint` runs Verilator `-Wall` and slang on the shipped build. `elab` checks the whole design for latches, combinational loops and undriven or multiply driven nets. `test` runs the unit testbenches and every top-level test of [dv/tests/tests.list](dv/tests/tests.list) in both simulators, and decodes every PHY capture with tshark. Every Verilator build carries line, branch and cover-point coverage, and `coverage` merges the files of those same runs and fails below 90% of lines or branches in total or in any unit folder, or on a cover point of the test plan that was not hit ([dv/coverage/README.rst](dv/coverage/README.rst)). `formal` proves the properties listed in [dv/formal/README.rst](dv/formal/README.rst) with SymbiYosys. `mutants` applies the one-line faults of [dv/mutants/mutants.tsv](dv/mutants/mutants.tsv) to copies of the RTL and runs each against its test, and proves the equivalent survivors. `.ci/run` installs tshark, zlib and scapy before it calls the test command. scapy 2.8.0 comes from PyPI and is used only by `dv/scripts/make_cases.py`, which generated the directed frames in `dv/tests/cases/`.

Outside CI, `make synth` synthesizes and times the full design, `make pnr` places and routes the whole switch with its 15 SRAM macros from [syn/pnr/config.mk](syn/pnr/config.mk) and [syn/lrs_switch.sdc](syn/lrs_switch.sdc) and runs the PDK's DRC on one window of the die (`make pnr-drc` and `make pnr-lvs` run the whole-die DRC and LVS), `make signoff-pnr` proves the routed netlist equal to the RTL and runs four top-level tests and the reset check from X on it (`make signoff` does the same on the synthesized netlist), and `make model` runs the Murphi model of the ring protocol at its checked sizes (`make model-known` runs a larger size that has not finished). The simulator, synthesis, layout and equivalence tools, with their versions and commands, are described in [tools/](tools/README.rst).

## Results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Cable cut to the manager's opening, P = 100 µs, N = 3, link indication 1.1 ms late, 1518-byte frames on every ring link, worst of 4 cut instants | 48.6 µs (48.6 and 48.2 for seeds 1 and 2 in the simulator, 48.6 for both in Verilator), found by the silence at both ends of the cut link | ≤ 320 µs | `make run-top-tb_ring_ring_cut_timing_s1` |
| Client link-down to the opening change reaching every switch, 1518-byte frames on every ring link, worst of 4 cables | 157.3 µs worst (157.3 and 36.1 for seeds 1 and 2 in the simulator, 36.0 and 36.1 in Verilator, see known issues) | ≤ 200 µs | `make run-top-tb_ring_ring_link_down_heal_s1` |
| Link-down of the cable between two clients whose engines were restarted 20 to 200 µs before, P = 1,000 µs, to the opening change reaching every switch | 36.8 µs worst (36.8 and 30.5 for seeds 1 and 2 in the simulator, 34.1 and 32.7 in Verilator) | ≤ 200 µs | `make run-top-tb_ring_ring_restarted_ends_s1` |
| Ring round trip against the testbench's SFD-to-SFD measurement, 24 samples, 4 sets of cable delays | 0.96 core cycles worst (seeds 1 and 2 in the simulator, 0.84 and 0.71 in Verilator) | ±2 core cycles | `make run-top-tb_ring_ring_rtt_s1` |
| 64-byte frames, every external port, unicast permutation | 148,793 to 148,819 frames/s per port, no drops | 148,810 frames/s, no drops | `make run-top-tb_single_linerate_s1` |
| 1518-byte frames, same permutation | 8,127 frames/s per port, no drops | 8,127 frames/s | `make run-top-tb_single_linerate_s1` |
| Line and branch coverage of the RTL over every Verilator run of `make test` | 99.5% of lines (3,746 of 3,765) and 98.6% of branches (1,475 of 1,496), every unit folder 91.3% or more, 46 of 46 cover points over 173 runs | ≥ 90% in total and per unit, every cover point | `make coverage` |
| Mutants killed or proved equivalent | 28 of 30 (23 killed, 5 proved equivalent), 2 waived | 30 drawn, at most 2 waived | `make mutants` |
| Formal properties | 62 proved without a bound (58 by k-induction, 4 by PDR), 1 cover reached | every property proved or bounded with its depth | `make formal` |
| Ring protocol model, three stations, one link event, one lost frame or late round, and a data frame | 350,995 states, no error, 587 s (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, short outages that lose up to five frames on any link, and a data frame | 340,991 states, no error, 472 s (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, one one-way link fault that lasts and a data frame | 803,685 states, no error, 474 s (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, one silent link fault that lasts and a data frame | 422,638 states, no error, 540 s (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, one one-way or silent fault on one link and its repair, seven sizes by link and kind, with the one-way fault on link 1 split by the end that hears nothing (invariants and deadlocks only) | 140,795 to 2,279,189 states, no error, 193 s to 382 s each on links 0 and 2, 273 s and 852 s for the two halves of the one-way fault on link 1 (1,616,640 states each, the first run at a load average of about 10) and 790 s for the silent link on link 1 (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, an open ring whose link has come back, one one-way fault and repeated reports (invariants and deadlocks only) | 1,657,634 states, no error, 845 s (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, an open ring whose link has come back and a data frame (invariants and deadlocks only) | 794,295 states, no error, 747 s (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, two link events and a manager restart (invariants and deadlocks only) | 2,750,159 states, no error, 415 s at a load average of about 10 to 17 (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, one link event, two client restarts and one lost frame | 203,208 states, no error, 408 s (over the five-minute aim, see known issues) | no error, at most 5 minutes | `make model` |
| Ring protocol model, three stations, one silent or one-way link fault, its repair and a data frame (invariants and deadlocks only) | not run with this release's rules, no verdict | no error, at most 5 minutes | `make model-known` |
| Synthesis, worst setup slack at the slow corner, core 64 MHz and RMII 50 MHz | +0.55 ns and +5.72 ns, clock crossings +7.78 ns or more against their one-period bound | ≥ 0 | `make synth` |
| Cells (registers), standard-cell and macro area | 108,089 (22,090), 1.88 mm² + 3.48 mm² for 15 SRAM macros | | `make synth` |
| Layout, die and core | 3,200 × 2,700 µm (8.64 mm²), core 8.39 mm², 69.7% used (cells and macros), standard cells 2.36 mm² after layout | | `make pnr` |
| Routed nets, router DRC violations | 149,750 nets all routed, 0 violations, 0 antenna violations | all routed, 0 | `make pnr` |
| Worst setup slack after routing, slow corner (1.08 V) | core +3.50 ns, RMII +6.26 ns | ≥ 0 | `make pnr` |
| Worst setup slack after routing, fast corner (1.32 V) | core +7.94 ns, RMII +6.14 ns | ≥ 0 | `make pnr` |
| Worst hold slack after routing, slow and fast corner | core +0.55 and +0.23 ns, RMII +0.81 and +0.32 ns | ≥ 0 | `make pnr` |
| Clock crossings after routing, setup against the one-period bound and hold, slow and fast corner | setup +8.52 and +12.72 ns, hold +0.58 and +0.28 ns | ≥ 0 | `make pnr` |
| SRAM read paths, slow corner | 6.3 ns (512 deep) to 9.4 ns (8192 × 32) clock to data, +4.97 ns or more to the read register | ≥ 0 | `make pnr` |
| Max slew, capacitance and fanout violations | 0, 0, 0 | 0 | `make pnr` |
| Power at the flow's default activity, slow and fast corner | 76.6 mW and 119.0 mW | | `make pnr` |
| PDK DRC of one window of 600 × 600 µm, rule tables without density | 0 violations, 8 markers inside the PDK's SRAM cell waived (see known issues) | 0 | `make pnr` |
| PDK DRC and LVS of the whole die | not run on this layout (neither finished on the layout of commit 3569cf6, see known issues) | 0 | `make pnr-drc`, `make pnr-lvs` |
| Routed and synthesized netlists against the RTL | equal (exit 0), 86 outputs and the pins of 15 macros compared | exit 0 | `make equiv-pnr`, `make equiv` |
| Gate-level runs of `smoke`, `learn_forward`, `core_reset` and `random_single`, routed and synthesized netlist | pass | pass | `make gls-pnr`, `make gls` |
| Netlist started from X, every control output known after reset, routed and synthesized netlist | pass | pass | `make gls-reset-pnr`, `make gls-reset` |

The ring figures are the testbench's own measurements at the pins: the cut is the instant both directions of the cable stop carrying frames, and the opening is the SFD of the topology change marked open at the manager's pins, which is urgent and leaves at once after the decision. The line-rate figures come from the SFD times in the PHY captures. Each PHY runs its own clock a few ppm away from the others, so a port's rate sits slightly above or below the nominal figure. The coverage, formal and mutant figures come from the clean-clone run of `.ci/run` on commit 3bedd1a, which merged 173 Verilator runs and left out the three that failed as known issues. In `ring_cut_timing` the PHYs keep their links up for 1.1 ms after the cut, and every cut is found by the two ends of the cut link, which hear nothing for 30 µs, become silent and report it, so the opening follows the first of those reports. The figure therefore does not measure an opening on test-frame loss alone, which from the test-round rules comes about 150 to 260 µs after the loss begins and which a cut no longer causes.

The synthesis figures are the synthesis tool's own setup timing of the netlist with ideal clocks and wire loads by fan-out. The layout figures come from one run of `make pnr` on the whole switch (not unit by unit) with the standard flow for the ihp-sg13g2 platform, at the slow (1.08 V) and fast (1.32 V) corners with propagated clocks, on commit 1394cd7, which holds the RTL of this release (commit 1114286) and its constraints and layout settings. The flow took 17 min 41 s on 4 cores and the DRC of the window 14 min 11 s in one process, on a machine that test runs shared. The synthesis tool sizes the netlist to its own layout estimate, which met with 0.24 ns to spare, and the report slack of +0.55 ns is where that sizing landed rather than a measure of logic depth. The estimate's latest path runs from the ring engine's enable register to the egress queues, as it did for the RTL before the ring client's and the classifier's last changes, whose report slack was +1.85 ns. The constraints bound every crossing between the core and an RMII clock by one core period (15.625 ns) with `set_max_delay`, instead of leaving the crossings untimed, and hold repair aims at 0.35 ns so that 0.2 ns remains after extraction, which costs about 18,000 more hold buffers than an aim of 0.2 ns. The equivalence proofs and gate-level runs above were made on that layout's routed netlist and on the synthesized netlist it came from. The gate-level runs have no delays, so they check logic and reset, not timing. The 64-byte and 1518-byte line-rate test also passed on the routed netlist (`make gls-pnr GLS_TESTS=linerate`), with 148,793 to 148,818 frames/s and 8,127 frames/s per port and no drops.

## Known issues

- Of the four-switch tests of the three cases this release mends, `ring_release_late_report`, `ring_release_early_change`, `ring_release_random` seed 3, `ring_purge_closing` and `ring_purge_lost_opening` pass in both simulators. Three runs stay known issues. `ring_release_random` seeds 1 and 2 show no loop and no frame received twice, but fail on ring checks alone: the manager's continuity frames show a topology-change sequence that lies between two it sent (13 between 12 and 14, and in Verilator 39 between 38 and 40), which the checks reject around the later change, and on seed 1 two continuity frames of the manager are flagged as hearing nothing 27.8 µs after a good frame, as was seen before this release. Whether the checks or the design are wrong there was not decided. `ring_release_report_repeat` passes in the simulator, and in Verilator its different timing leaves it without its case in every try, which fails it. `ring_release_late_report` and `ring_release_report_repeat` failed on the RTL before this change on the fault itself (a loop), and so did `ring_purge_lost_opening` (frames back at their source and received twice). `ring_release_early_change` was not run on that RTL. `ring_purge_closing` runs 4 closings in `make test` (`+PURGE_CLOSINGS` sets another count) and did not show the old fault on the RTL before the change in 4 or 16 closings, so it does not show that mend.
- Every drop window now stays open until the port's neighbour has shown the change in a continuity frame, a topology change or a test frame. The neighbour sends that continuity frame after the frame it is sending, so under full-size traffic a ring port drops its neighbour's data for up to about 130 µs plus W after every change, where it dropped for W alone before, and for as long as a repeat takes where the first copy of the change was lost. The protection relies on every switch of the ring running its engine, as the specification already requires.
- The clean-clone run of `.ci/run` on commit 3bedd1a with an empty HOME passed in 72 minutes on an 8-core machine that nothing else loaded, past the half-hour aim (within the two-hour limit). The test command is bound by CPU time rather than by its order, and most of it goes to the `tb_ring` runs, which every top-level test makes once in each simulator, and to the Verilator build of `tb_ring`. This release's release and purge tests, which run for several milliseconds under full-size traffic, added to it. Half an hour needs fewer or shorter top-level runs, for example the ring tests in one simulator only, and that was not done.
- The PDK's DRC of the whole die and its LVS do not finish on an 8-core machine with 23 GB, so `make pnr` checks one 600 × 600 µm window of the die (standard cells, routing, fill and the pin edges of two database macros) with the DRC rule tables, without the density rules, and runs no LVS. `make pnr-drc` and `make pnr-lvs` run the whole-die checks under an 8 GB memory cap per process, and each fails unless its check finishes with a clean verdict. A run that logs a KLayout error fails as well, because a worker thread that runs out of memory only logs the error and drops that rule's markers. They were not run on this release's layout. On the layout of commit 3569cf6, whose RTL differs from this release's only in the ring engine and its wiring, the DRC's rule tables reached 7.5 GB, logged 8 such errors (rules NW.b and AFil.c1) and were stopped after 25 minutes before the density rules started, and the LVS was still extracting nets from about 700 million polygons when it was stopped after 2 hours at 6.5 GB. On an earlier layout the DRC was stopped after 21 minutes at 7.4 GB and the LVS after 63 minutes at 6.5 GB, both without a result, and in earlier releases the rule tables grew past 9 GB and were stopped by the kernel after about 75 minutes. Both targets therefore fail on such a machine, and the whole-die DRC and LVS are a miss of this release. The rest of the die, including the other macro pin edges, the ports and the power ring, is not checked by the PDK's DRC. In the window the DRC marks 8 pin corners 1 nm off the 5 nm grid (`metal1_pin_Offgrid`) inside the SRAM macro's own cell `RM_IHPSG13_1P_BLDRV`. The same pin box stands in the GDS of every single-port SRAM macro of the PDK, so these markers are waived by cell and rule in `syn/pnr/drc_waivers.tsv` and listed apart in the summary. Markers that reach into the 30 µm band around the window, where the clip cuts shapes, are not counted (1,876 in this release's run).
- The constraints bound every clock crossing by one core period with `set_max_delay` and time its hold at the nearest edges of the two unrelated clocks. That hold check has no physical meaning, and hold repair adds buffers on those paths to meet it. No `set_false_path -hold` was added.
- The equivalence proof runs with its control rule off, because the design has five clocks, so glitches on clocks and resets and the clock crossings are not checked by it. Registers are matched as a whole rather than one to one, and the SRAM macros are compared at their pins. A fault planted in a copy of a netlist gave no answer within the 30-minute budget (a failure, not a pass), so a real fault may show only as a time-out, and gate-level simulation is then the way to find it.
- The protocol model's sizes, what each leaves out and the deliberate faults it catches are listed in [model/README.rst](model/README.rst), which may describe runs that the Results table does not repeat. The table's model figures come from single runs, each beside a second model check on a machine that simulation jobs shared. The Murphi model in `model/` follows the specification at small sizes: a manager and two clients, with one link event and one lost frame, with short outages that lose up to five frames, with one silent or one-way fault that lasts or is repaired, with two link events and a manager restart, or with two client restarts. [model/README.rst](model/README.rst) lists what it leaves out (among them a second manager, more than two clients, the 16,384-round count of held ports, a client restart together with the data frame, the 30 to 45 cycles between the generator's take and the queue, and faults that pass continuity frames but lose every test frame). The repair and restart sizes check no settling, because their liveness pass was too slow. Of its deliberate faults, the note one less that a restart frame gave a held port whose round the client had already taken, the old rule that opens on test-frame loss, a release without an indication, rounds without the locate flag, an answer to a locate frame that arrived on the Disabled port and a loss state that ends with a manager port down are caught, with five older ones. Five older faults are not caught, because they concern openings on test-frame loss, which the rules do not make. `FaultNoFreshCheck` and `FaultNoContinuity` ran out of time without a counterexample, and `FaultFlaggedAnyTime` (a flagged report taken at any time) is not caught, because the model has no delay between the generator's take and the queue, which is what that rule guards. The repair together with the data frame (`make model-known`) was not run with this release's rules and has no verdict. In the previous release it was stopped after 75 minutes without an error. The model runs outside CI with `make model`, which needs the Debian package rumur.
- Most sizes of the protocol model ran past the five-minute aim in this release's runs, which shared the 8-core machine with a second model check and simulation jobs at a load average of 17 to 39. There the generation and compilation of a checker alone took 2.5 to 4.5 minutes, against about 60 s at a load of 10, and the searches ran at about a quarter of the speed. At the higher load only three repair sizes of links 0 and 2 finished within five minutes (193 s to 289 s), and the one-way fault on link 2 took 382 s. The restart size with two link events (2,750,159 states) is over five minutes at a load of 10 to 17 as well (415 s). It and the silent link on link 1 were split by the link events, the order of the restart and the end that finds the fault, and each split left almost all of the states in one size, because most states come after the events, so both are kept whole. Only the one-way fault on link 1, split by the end that hears nothing, came down from 2,338,531 to 1,616,640 states per size, and one half took 273 s at a load of 10. The sizes were not timed on a machine without other jobs.
- The protocol model finds a case that this release does not mend, after a client's engine is disabled and enabled again. Two clients at the ends of a held link that are restarted while the ring is open forget the hold, and the ring is a loop until a later round closes it (so the model enables again only a client that holds no port). It was not simulated on the RTL. The specification's rule that a client's enable starts it with no port held is unchanged.
- Test-frame loss never opens the ring, so a break that its ends do not report and that the locate rounds do not find keeps the ring closed in the loss state, with the segment behind the break cut off. Every lasting outage on a ring link makes its ends silent within about 30 µs, so such a break needs a fault that passes continuity frames but loses every test frame, or a client that cannot send its report (both of its ring ports down). Software sees the loss state in `RegRingStatus` and the test-loss interrupt.
- The classifier decides every frame taken before a ring-control frame before the ring engine hears of it, and takes no frame until the flush, windows and port states that the engine sets on it are seen, so an opening or closing caused by a received frame never changes the destinations or the learn of a frame that ended before it. A flush that no received frame causes (an opening at a round's end in the loss state, the repeats of a topology change, a client's own ring port going Disabled, `RegFdbFlush`) has no such hold. A frame taken in the last three cycles before it, or a few more when the forwarding database stalls, is still compared after the flush and learns with the new epoch, so its entry survives that flush. Its destinations are not affected. Closing this needs the epoch of the take carried into the learn, which was not done. The hold lasts a fixed three cycles after the engine hears of the frame (`EngineLag` in `lrs_classifier`), matched to the ring engine's present latency, and no assertion checks that match.
- `ring_restart_note` needs a link-down report that reaches the manager after a later round has passed the client. Every copy that the client sends after the restart frame carries one less, and every earlier copy travels ahead of that frame, and the cables of the testbench never delay a frame, so the test holds the client's first copy back (the manager receives it as an aborted frame) and plays the same bytes into the manager's primary later. The loop it shows on the RTL before the mend therefore rests on that delay, while the early release of the held port fails without it.
- The ring checks cannot tell a closing round that the manager forgot after its change marked closed was replaced before it left from an opening whose change was dropped, so that fault would pass them.
- `ring_abort_resend` seed 2 runs as a known issue. Its only error is a stale-port report of the ring checks: a 1518-byte unicast left S1's port 1 alone at 1409.1 µs, 19.1 µs after the checks placed the cut of cable 1 and S1's flush. The captures show a test frame crossing that cable at about 1402 to 1414 µs and S1 reporting the link down only at 1448.5 µs, so either S1 kept sending on a port whose link had dropped (a fault of the design) or the checks took the wrong instant for the cut. It was not decided which, and the instant at which the PHY model dropped S1's link was not read. It fails in the same way with the RTL of commit dbb3d3c, before this release's changes to the restart note and the classifier. It fails in the simulator and passes in Verilator, and seed 1 passes in both.
- `ring_disable_hold` (seeds 1 and 2) runs as a known issue. It passes in the simulator, and in Verilator its search for the instant at which S1's relayed report meets the generator's take of the link-up copy finds no offset between 1.453 and 1.500 µs, so the refused copy that it checks is never made. This release's classifier change lets the ring engine hear of a received ring-control frame a few cycles later, which may have moved that instant out of the search, but the cause was not traced and the search was not widened.
- In `ring_link_down_heal` seed 1 in the simulator the heal of one cable took 157.3 µs, within the 200 µs target but four times the other cables' 36 µs. From the second cable on, that run differs from the runs before this release's classifier change, because its first closing lands one cycle later and the later breaks fall at other instants. At the slow cable the captures show that S2 refused to relay the first copy of the opening change, because its ring port was still sending an older change, which the specification allows, and a repeat reached S3. It was not shown that the refusal is unrelated to the classifier change. Seed 2 and both Verilator runs stay at 36 µs.
- A client takes a link-down report written before its first test frame only while no frame arrives on the failed port, so that the report reaches the manager ahead of any round that crosses the failed link later. The ring engine learns of an arriving frame from the continuity unit (`rx_busy_i`), which must also pulse in the cycle a port's link returns. The client's assertions check that contract, and a module that drives `lrs_ring` in another way must keep it.
- The ring tests of short outages (`ring_urgent_bit_errors`, `ring_short_outages`, `ring_outage_link_up`, `ring_outage_return`) keep their outages to 4 to 7 µs both ways and 8 to 12 µs one way, well below the silence. Outages of about 10 to 30 µs, which an end may or may not find, are covered only by the ring of engines in the unit testbench, which has no link continuity. In every cut of `ring_cut_timing` a report from an end of the cable reached the manager first, so the path on which every report is lost and only a locate round finds the break is measured only in the unit testbench (`locate_finds_link`, opening within 320 µs of the cut).
- The manager's formal properties for the new rules (`mgr_open_indicated`, `mgr_secondary_indicated`, `mgr_release_indicated`, `mgr_mark_indicated`) are proved by PDR on a constrained harness (P = 50 µs, N = 2, a tick every cycle), and they are weaker than the specification: any link-down report counts as an indication for 4 cycles. A fault in them may show only as a time-out of that proof, which fails the target, because PDR gave no answer within 900 s on a planted fault that opens the ring on a shared loss. The client's formal shadow takes the client's own count of waiting copies in the stretches where a flagged copy may be withdrawn or dropped, so the number of copies kept across them is not checked.
- Power at the flow's default switching activity moves between layouts by more than the RTL explains. It was 76.0 mW at the slow corner before this release's ring engine and link changes, 91.4 mW and then 89.1 mW on two layouts of earlier forms of this release's RTL, and 76.6 mW on the layout above, each for about the same number of cells. Power has no target, and the cause was not traced.
- The capacitance limits are met after routing with little to spare. The incremental global route after each design repair moves nets around congestion, and the first layout of this release's RTL ended with three drivers over their 0.30 pF limit (0.35 to 0.36 pF) after the final extraction. The repair after global route now runs three passes, each on the routes of the one before. In a layout of an earlier form of this release's RTL the global-route parasitics after the third pass still showed 5 slew and 5 capacitance violations (up to 0.08 pF over the limit), and the final extraction showed none. In the layout above the third pass found none left. A later change of the RTL or the settings may bring such violations back.
- Two continuity frames lost in a row on an idle ring link leave about 31 µs without a frame, at the edge of the 29 to 31 µs silence, so the port may or may not be taken as failed. One lost frame never is, and three always are.
- With the engine enabled, test frames take about 6.7% of each ring port at P = 100 µs (13% at 50 µs), so a ring port offered 64-byte data at full line rate is oversubscribed and tail-drops. The line-rate test runs with the engine disabled.
- At P = 50 µs the fast profile has little margin. In `ring_false_open_fast` under full-size unicast traffic the urgent round trip on the four-switch ring reached 34.2 µs against the 60 µs wait, and 51 test frames of normal rounds were lost in 1.5 ms (Verilator runs of both seeds in an earlier release). The ring stayed closed in both.
- Two rules of the ring engine section are checked by no top-level test: that no report is stale once 16,384 rounds have passed, and that a manager holds its drop windows while its decided change waits for the generator (at the pins that wait lasts at most about 6 µs behind its own previous copy). Both are checked in the ring engine's unit testbench, the first by `stale_age` and the second by `held_change_windows` and `replaced_change_windows`, with the window unit fed by the engine. The second is also proved on the manager (`mgr_change_holds_windows`, `make formal`), and the generator's hold after its take is not proved. A return and a report in the same cycle cannot meet at the engine's single frame input, so the unit testbench checks a report in the cycle after the return. `ring_cpu_window` uses directed CPU frames only.
- The specification now states what the engine does with a topology change offered to the generator before a newer decision (it is still sent), a test frame not taken by its round's end (dropped, or sent uncounted once offered) and the fields of a delayed test frame (those of the moment it is offered). The unit testbench's model accepts either outcome in each of these, so no test checks them. The model also ends a round exactly at its tick where the engine may end it a tick later, so a test frame taken in between is counted differently.
- A manager's pending topology-change copies and a client's pending reports wait in counts that saturate at three, and a copy beyond that is dropped, which the specification allows only after the generator has held its frame for three repeat spacings. Assertions check that bound. Link flaps add to a client's count without the timer's spacing, so a fast burst of flaps could drop a report sooner and fire the check. No test makes such a burst, and no test reaches the manager's drop at all.
- `ring_false_open` and `ring_false_open_fast` fail on any tail drop at a ring port, which under their load can only be a ring-control frame refused by its place. In runs of both simulators on the tree before the generator's hold, 3 to 21 test frames were replaced at clients and none was refused. The egress unit testbench reaches the refusal. The margin behind the claim that a replacement is never refused in the switch is not measured. `ring_queued_copies` places its relayed report from frame starts it measures in the same run and reaches its case in 2 of its 6 attempts on both seeds, because the continuity frames of S1 and S2 fall at nearly the same place in every attempt, so a shift of a few microseconds could leave every attempt without the case (which fails the test). Its margin was measured only on one side (about 6.2 µs). `ring_disable_hold` has a single disable attempt about one cycle after a polled take. No top-level test covers a held place whose port becomes Disabled.
- Link continuity changed what several ring tests can reach, and they were adapted to it. `ring_restart` now disables the manager for 5 µs, because an outage past 30 µs makes its neighbours silent, so the restart flag's sequences after a longer outage are checked by no top-level test (such outages occur only at the ends of `ring_disable_pending`, `ring_disable_hold` and `ring_queued_copies`, which check release and closing). `ring_model_test_cut` searches 10 instants over 15 µs for its cut window and `ring_model_restart_reports` reaches its case with 9 to 26 µs of margin, so a timing shift may make them report that the case was not reached. `ring_restart_hold` no longer compares S0's blocked counters with the reference model, which does not track the neighbours' silence. A port in RMII reset has the harness's strict transmit checks off, because the reset cuts its frame at the pins.
- The egress unit testbench holds the link unit's hold input low, so the withdrawal of a data frame waiting behind a continuity frame is reached only by top-level tests (`link_urgent_wait`). The drop of a frame offered to a MAC whose RMII side is in reset is reached by the MAC unit testbench and `link_reset_taken` only.
- A port whose RMII reference clock stops while its reset stays high keeps the frame in its transmit path, and its cells, until the clock returns. This follows from the design and was not simulated.
- Verilator builds the top-level harnesses' test code without optimisation (`dv/tb/vl_testbench.mk`), because every test task is inlined into one coroutine that the C++ compiler otherwise takes many minutes to optimise. The `tb_ring` build still takes about four minutes on an idle machine.
- Mutant M32 (reset value of the MAC's Gray time sample) and M20 are waived with their reasons in `dv/mutants/resolved.tsv`.
