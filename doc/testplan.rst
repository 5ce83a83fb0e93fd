Test plan
=========

Every test is self-checking. Expected values come from the transaction-level reference model in ``dv/model`` or, for the unit testbenches, from a model written inside the testbench, and never from the design. The top-level tests run in both simulators from ``dv/tests/tests.list``, and every PHY capture is decoded by tshark afterwards. A test ends with its scoreboards empty, every counter equal to the model's, and ``RegFreeCells`` back at 512.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Testbench
     - What it covers
   * - ``tb_mac``
     - RMII receive and transmit at ±100 ppm, every error class and its precedence, CRS_DV toggling, padding, sender and underrun aborts, timestamp insertion and accuracy, the exact 96-bit gap, counters and their clear, RMII and core resets in mid-frame, the start threshold after each reset
   * - ``tb_fdb``
     - Lookups and learns against a model of the table, full sets, static entries, software commands during traffic, same-set stalls, flush within 16 cycles, learns racing a flush, epoch wrap and the all-dead state, scrub of four dead ways in one write, aging with short periods
   * - ``tb_qm``
     - Writers, arbiter and queue manager with a behavioural consumer: data integrity, reserve for ring-control cells under a full buffer, truncation, reference counts with releases in one cycle, free count back to 512, reset in mid-traffic
   * - ``tb_egress``
     - Strict priority and per-queue order, tail drop against thresholds, the ring-control queue's two places with replacement and urgency, urgent cut of a data frame and its resend or discard, discard by port state and by epoch, no underrun at line rate
   * - ``tb_cls``
     - Forwarding masks for every row of the destination table, multicast bins from an independent CRC, ring-control relay and consumption, relay urgency, blocked sources and frames blocked at any moment of their reception, drop windows by overlap, epochs taken from the lookup, destinations purged at enqueue across 20 flushes
   * - ``tb_afifo``
     - Asynchronous FIFO with metastability modelled, resets of either side in mid-traffic
   * - ``tb_header``
     - Every constant of the C register header, taken from the header itself, against the RTL register package, through DPI-C, and the committed header against a fresh one from the generator

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Forwarding
     - ``smoke``, ``learn_forward``, ``flood``, ``filter_source``, ``blocked_port``, ``cpu_delivery``, ``ring_ctrl``, ``ring_queue_limit``
   * - Queues
     - ``pcp_priority``, ``tail_drop``, ``buffer_full``, ``reserve_full``, ``mcast_port_down``, ``flush_queued``
   * - Frame checks
     - ``mac_errors``, ``size_boundaries``, ``cpu_tx_errors``, ``ring_bit_errors``
   * - Forwarding database
     - ``learn_full``, ``fdb_commands``, ``fdb_capacity``, ``fdb_cpu_traffic``, ``learn_two_ports``, ``aging``
   * - Resets
     - ``core_reset``, ``core_reset_first``, ``rmii_reset``, ``rmii_reset_each``, and random-start runs of ``core_reset``, ``random_single`` and ``ring_random``
   * - Throughput
     - ``back_to_back``, ``linerate``, ``cpu_hold``
   * - Random traffic
     - ``random_single``, ``ring_random`` (four switches, every station, no loss, corruption or duplicate)
   * - Registers
     - ``regs`` (ring registers, clamps and locks included), ``reg_timing`` (read data from the setup phase)
   * - CPU port
     - ``cpu_ring`` (wrap at every page, exact fill, overflow and recovery, start and stop rules), ``cpu_irq`` (causes, mask, write-one-to-clear, a cause in the cycle of its clear), ``cpu_backpressure``, ``cpu_ring_traffic`` (four switches)

Ring tests
----------

The ring tests run on ``tb_ring``, four switches with S0 as manager and S1 to S3 as clients. Every test that enables the engines runs the invariant checkers of ``dv/tb/lrs_ring_checks.svh``: once the ring is closed and quiet, exactly one manager ring port blocks (register polls every 25 µs, and no data frame crosses the blocked port at the pins); no station or CPU receives a frame twice, also during topology changes; and after a flush seen at the pins a unicast frame leaves on one ring port alone only towards where its destination has been seen since. During a topology change the scoreboard accepts loss but never a duplicate or a damaged frame.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Cable cut found by test-frame loss within 320 µs (P = 100 µs, N = 3), link indication delayed past 1 ms, full-size traffic on every ring link
     - ``ring_cut_timing``
   * - Link-down report heals the ring within 200 µs with full-size frames on every ring link
     - ``ring_link_down_heal``
   * - Round trip within ±2 core cycles of the testbench's SFD-to-SFD measurement, several cable delays
     - ``ring_rtt``
   * - A single lost test frame below the threshold
     - ``ring_single_loss``
   * - Two segments failing at once, then one repaired (R2)
     - ``ring_two_cuts``
   * - A link flap during a flush (R1)
     - ``ring_flap_flush``
   * - A full buffer while topology changes must leave, P = 50 µs (R11)
     - ``ring_reserve``
   * - A MAC relearned on the other ring port mid-flush (R5)
     - ``ring_relearn``
   * - Two managers configured (R7)
     - ``ring_two_managers``
   * - Bit errors in one direction only (R8, S3)
     - ``ring_one_way``
   * - Full-size traffic on an intact ring at P = 100 µs must not open it (S1, R4), and the fast profile at P = 50 µs
     - ``ring_false_open``, ``ring_false_open_fast``
   * - An old test frame arriving after the ring opened (S2)
     - ``ring_late_test``
   * - RMII reset of the manager's primary, and of its secondary, on a closed ring (S4)
     - ``ring_manager_port_reset``, ``ring_secondary_reset``
   * - A data frame aborted by an urgent frame, resent once intact, or discarded after a flush (S6)
     - ``ring_abort_resend``
   * - Every repeat of a closing topology change lost (R2)
     - ``ring_lost_changes``
   * - Flooded traffic across cuts, flaps and repairs (R6)
     - ``ring_duplicates``

Each counterexample of the ring protocol model is a ring test:

.. list-table::
   :header-rows: 1

   * - Model counterexample
     - Test
   * - An old copy reaches the secondary between the decision to open and the topology change leaving
     - ``ring_open_window``
   * - A late test frame in a relay queue shuts out the urgent one
     - ``ring_urgent_replace``
   * - A link-down report from before a flap opens a closed ring
     - ``ring_stale_report``
   * - The manager closes with one of its ring ports down
     - ``ring_close_port_down``
   * - A full ring-control queue drops an urgent test frame
     - ``ring_test_slot``
   * - A test frame carrying the closed state releases a port without a flush
     - ``ring_test_carries_change``
   * - A topology change whose relay was dropped opens no drop window
     - ``ring_window_without_relay``
   * - A held port is never released after its link-up report is lost
     - ``ring_lost_link_up``
   * - One-way loss never ends after a second break
     - ``ring_one_way_second_break``

``tb_ring_engine`` (``dv/unit/ring``) checks one engine at a time against the transaction-level model of ``dv/model/lrs_ring_engine_model.svh``, with the microsecond tick every 4 cycles, in directed manager and client tests and random rounds. It also runs a protocol ring of four engines joined by behavioural links that relay, stamp, lose frames and cut links, with the invariants checked every cycle and a settling bound after the last link event.

The formal target (``dv/formal``) proves the FDB flush bound, the ring-control queue's places and order, and the manager's single blocking port, and checks the queue manager's cells to a bounded depth. Its checkers are also bound into ``tb_fdb``, ``tb_egress``, ``tb_qm`` and ``tb_ring_engine``.
