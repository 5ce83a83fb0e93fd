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
     - RMII receive and transmit at ±100 ppm, every error class and its precedence, CRS_DV toggling, padding, sender and underrun aborts, timestamp insertion and accuracy, the exact 96-bit gap, counters and their clear, RMII and core resets in mid-frame, transmit frames offered during an RMII reset and around its release (taken and dropped without a count) and after a core reset (sent once the FIFO is released), the start threshold after each reset
   * - ``tb_fdb``
     - Lookups and learns against a model of the table, full sets, static entries, software commands during traffic, same-set stalls, flush within 16 cycles, learns racing a flush, epoch wrap and the all-dead state, scrub of four dead ways in one write, aging with short periods
   * - ``tb_qm``
     - Writers, arbiter and queue manager with a behavioural consumer: data integrity, reserve for ring-control cells under a full buffer, truncation, reference counts with releases in one cycle, free count back to 512, reset in mid-traffic
   * - ``tb_egress``
     - Strict priority and per-queue order, tail drop against thresholds, the ring-control queue's two places with replacement and urgency, urgent cut of a data frame and its resend or discard, discard by port state and by epoch, no underrun at line rate, and a test frame offered in every cycle while replaced frames wait for the release register (release grants 0 to 12 cycles late), with every acceptance, handover and release request checked cycle by cycle against two replaced-frame registers per place, and a random hold of the place for the generator's frame with marked generator frames (other frames refused, an urgent frame over a held frame that is not urgent, a waiting frame kept back for a held urgent frame while data frames go)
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
     - ``learn_full``, ``fdb_commands``, ``fdb_capacity``, ``fdb_cpu_traffic``, ``learn_two_ports``, ``aging``, ``fdb_port_field`` (read and delete with 5, 6 and 7 in the port field of ``RegFdbEntry``)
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

The ring tests run on ``tb_ring``, four switches with S0 as manager and S1 to S3 as clients. Before any engine is enabled, every ring test writes 0 to ``RegRingHold`` on every switch, because the ring has just been reset and no earlier frame of the manager can be on it. With the reset value the manager's first enable would wait 2.4 ms after the reset. Only ``ring_restart_hold`` and ``ring_model_restart_reports`` set a hold of their own. Every test that enables the engines runs the invariant checkers of ``dv/tb/lrs_ring_checks.svh``: once the ring is closed and quiet, exactly one manager ring port blocks (register polls every 25 µs, and no data frame crosses the blocked port at the pins); no station or CPU receives a frame twice, also during topology changes; and after a flush seen at the pins a unicast frame leaves on one ring port alone only towards where its destination has been seen since. During a topology change the scoreboard accepts loss but never a duplicate or a damaged frame. A run with the engines on fails if no register poll judged the manager's ports. The same checkers watch link continuity at the pins: a ring port whose engine is enabled, whose link is up and whose RMII domain is out of reset must start a frame within 18 µs of the end of its last one (10 µs of idle hand-over, one 64-byte frame time and the MAC's latency), and every continuity frame must leave a ring port of an enabled engine with the layout of the specification. Its flag bit 0 must be clear while a good frame has reached the sending port in the last 29 µs before the flag was handed to the MAC and fewer than two damaged frames have followed it. A continuity frame that leaves back to back behind another frame can be handed over about 4 µs before that frame ends at the pins. That a port which hears nothing does set the flag is checked only through the silence it causes at the far end. The checkers also follow each switch's topology-change sequence from the frames its ring ports receive (the client rules) or send (a manager's changes). Bytes 16 and 17 of every continuity frame must hold that sequence around the frame's SFD. A manager may also show a sequence that none of its changes carried, newer than the last one sent and older than the next, because a change can be decided and never leave. After every flush that the pins show (a client's received change, link-down report or test frame that moves its sequence, a manager's received change), each ring port whose link stays up must send a continuity frame within 140 µs, back to back behind the frames it had offered to its MAC before the flush, with no other frame from its queues but an urgent ring-control frame ahead of it, and no data frame that the switch received before the flush may leave after it. Bytes 22 and 23 of the manager's test frames and changes must hold its closing round, never one older than they carried 140 µs before, and reports carry 0. The value is 0 after the enable and is set by the end of the restart, a closing and the return of a link-up round on a closed ring. A new value must be the newest round whose two frames had come back when a frame first carries it. Apart from the restart round, the continuity frames must show a topology change decided between that return and that frame, either a change marked closed carrying the value or one that never left because an opening replaced it first. The two ``ring_purge`` tests leave the stale-port suspects unjudged and print their number, because their traffic fills queues that tail-drop the other copies of a flooded unicast frame, which the check cannot tell from a frame sent to a stale port.

A test never passes without the check it names. Every wait with a limit (for a state, a counter, a frame at the pins, the ring going quiet before aborts are judged, or delivery to the scoreboard) fails the run with a message when the limit passes, and a wait that a case is timed from ends the run there. The layout and relay checks and the window checks fail when they find no frame to judge. Expected sequence numbers come from the frames at the pins and the protocol rules (for example, an opening and a closing each step the change sequence once), and ``RegRingSeq`` is compared with them rather than taken as the expected value.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Cable cut opens the ring within 320 µs (P = 100 µs, N = 3), link indication delayed past 1 ms, full-size traffic on every ring link. The ends of the cable find the cut by their silence, and every opening must follow a link-down report of one of them at the manager.
     - ``ring_cut_timing``
   * - Link-down report heals the ring within 200 µs with full-size frames on every ring link
     - ``ring_link_down_heal``
   * - Round trip within ±2 core cycles of the testbench's SFD-to-SFD measurement, several cable delays
     - ``ring_rtt``
   * - A single lost test frame below the threshold. Only the urgent round after it carries the locate flag, and no client answers it.
     - ``ring_single_loss``
   * - Two segments failing at once, then one repaired (R2). The release round carries the locate flag, the ends of the segment still cut answer it with its sequences, and the release follows.
     - ``ring_two_cuts``
   * - A link flap during a flush (R1)
     - ``ring_flap_flush``
   * - A full buffer while topology changes must leave, P = 50 µs (R11). The intact ring must not open before the cut.
     - ``ring_reserve``
   * - A MAC relearned on the other ring port mid-flush (R5)
     - ``ring_relearn``
   * - Two managers configured (R7). Each consumes the other's test frames, so each enters the loss state once, and neither opens.
     - ``ring_two_managers``
   * - Bit errors in one direction only (R8, S3). The test frames of one-way loss are marked not closed and carry the locate flag.
     - ``ring_one_way``
   * - Full-size traffic on an intact ring at P = 100 µs must neither open it nor put the manager into the loss state (S1, R4), and the fast profile at P = 50 µs. No ring-control place refuses a frame: the tail-drop counters of every ring port stay at 0, and the run reports how many test frames were replaced or cut at a client.
     - ``ring_false_open``, ``ring_false_open_fast``
   * - An old test frame arriving after the ring opened (S2)
     - ``ring_late_test``
   * - RMII reset of the manager's primary, and of its secondary, on a closed ring (S4)
     - ``ring_manager_port_reset``, ``ring_secondary_reset``
   * - A data frame aborted by an urgent frame, resent once intact, or discarded after a flush (S6). A frame cut before byte 20 carries no id ahead of its complemented FCS, so it is counted and left unjudged.
     - ``ring_abort_resend``
   * - Every repeat of a closing topology change lost (R2): the closed manager answers the link-up reports and their repeats with exactly one change, sent R = 3 times
     - ``ring_lost_changes``
   * - Flooded traffic across cuts, flaps and repairs (R6)
     - ``ring_duplicates``
   * - Bit errors that cost an urgent round its frames (P = 100 µs, N = 3, R = 3, S = 124 µs, W = 16 µs). Round k loses its frame from S0 port 1 to one bit error on cable 0, and the urgent round k + 1 loses both frames to one bit error each on cable 1, no later than 30 µs after its start. The manager must enter the loss state (``RegRingStatus`` 0x03, ``RegRingMiss`` 0x213, ``RegRingCnt`` 15 at 1, the test-loss cause) with its secondary Blocking, and round k + 2 must close it again without a topology change. Every station sends a 64-byte broadcast 90 and 102 µs after the urgent round started, and each must reach every other station and every CPU exactly once. The flags of rounds k to k + 3 are checked, and no port may be Disabled and no client may report.
     - ``ring_urgent_bit_errors``
   * - Ten outages on all four cables, under light broadcast traffic, each started while the test frame of a chosen round crosses the cable, with both links up. An outage of L µs can leave a port without a word for about L + 20 µs when it breaks both directions and L + 14 µs when it breaks the frame's direction only, so the outages last 4 to 7 µs both ways and 8 to 12 µs one way, and no end sees them. Rounds 0 and 1 lose both frames (loss state), rounds 2 and 3 one frame each in it, and round 4 closes the ring. Rounds 5 to 8 then lose direction 1 (one-way loss after round 8, ``RegRingStatus`` 0x0B) and round 9 closes it. The flags of rounds 0 to 10 are checked, the manager must never open or forward on its secondary, no port may be Disabled and no client may report, and broadcasts reach every station once afterwards.
     - ``ring_short_outages``
   * - Cable 1 fails with its links, the ring opens, and cable 1 comes back 45 µs into a normal round. The urgent round that the link-up reports ask for loses both frames to outages on cables 2 (10 µs, one way) and 3 (6 µs, both ways). No port is Disabled, so the manager must send no release, the ends of cable 1 stay held, and the next round closes the ring. No ring port may forward all the way round at any time.
     - ``ring_outage_link_up``
   * - An RMII reset of S0's primary opens the ring, and the primary returns marked while S3's port never leaves Forwarding. The urgent round of the return loses both frames to outages on cables 0 (11 µs, one way) and 2 (5 µs, both ways). The mark must stay and the primary Blocking until the next round closes the ring, so S0 never forwards on both ring ports.
     - ``ring_outage_return``
   * - Clients restarted on a running ring (P = 1,000 µs). S2 and S3 are disabled 60 µs after round 1 has passed every switch and enabled 5 µs later, and cable 2 goes down at both ends 20 to 200 µs after that (drawn from the seed). The first report of each end must carry flag bit 3 and sequences 0, none may be taken as stale, and the opening change must reach every switch within 200 µs of the cut, measured as in ``ring_link_down_heal``. The ring is then repaired and closes, and the held ends are released.
     - ``ring_restarted_ends``
   * - A link-down report that reaches the manager late, after its port came back held and the ring closed on the round it carries. With P = 100 µs, N = 3, R = 3, S = 124 µs and W = 16 µs, every station sends unicast and broadcast frames of 64 to 604 bytes about every 100 µs. Each try takes cable 1 down 60 µs after a round started and brings it back once S0 is open, so its ends are held and the next round k closes the ring. S3's port 1 then fails in one of two ways, in turn from try to try. Either cable 3 stops carrying frames towards S0 24 µs before round k starts, so S0's port 0 falls silent after sending round k's frame and its flagged continuity frame makes S3's port 1 silent (the cable carries again from that frame on), or cable 3 stops carrying frames towards S3 once round k's frame has reached S3, and S3's flagged continuity frames reach S0 with their FCS complemented so that S0's port 0 stays up. The cable then carries again once S3's port is silent, except that until the port hears again it still loses each frame of S0 marked closed (the closing change and the test frames that carry its sequence), so the port comes back on a frame that does not carry the closing. A try counts when S0 closed the ring on round k (the register polls see its secondary go Blocking within 5 µs of round k's later return), S3's first report carries round k and left S3 before round k came back, its copy reached S0 after the closing change and after S3's first link-up report, and no frame with the closing change's sequence or a newer one reached S3 before that link-up report. Up to 16 tries are made, and none counting fails the test. S3's port 1 must then stay Blocking until a closing round (bytes 22 and 23) newer than k reaches S3, no register poll may find every ring port Forwarding, whatever cable is broken, and no station may receive a frame twice.
     - ``ring_release_late_report``
   * - A repeat of the report opens the ring after the closing change. A bit error costs a normal round k - 2 its test frame into S1, so round k - 1 is urgent and round k a normal round, and cable 1 goes down 40 µs into round k - 1. Once S0 has taken back both copies of its opening change, or 10 µs before round k, S0's CPU sends a directed frame on port 1 in queue 3, to an address that no switch owns, sized to end 45 µs after round k starts, so round k's frame on that port leaves behind it. S3's port 1 fails as in the second way above. A try counts when the first copy of S3's report reached S0 before round k came back and a later copy with round k reached it after the closing change and after the closing sequence had reached S3, with S3's port back before that sequence as above.
     - ``ring_release_report_repeat``
   * - A closing decided before the failure releases the port before its report arrives. Cable 3 stops carrying frames towards S3 once S2 has sent round k's other frame on to S3, which relays it to S0 within the 29 µs that S3's port needs to fall silent, so S0 closes first and its copy of the closing change towards S3 is lost, and the cable carries again as in the second way above. A try counts when S0 closed the ring on round k, round k came back (and the ring closed) at least 2 µs before the earliest moment S3's port can have failed (29 µs after the last frame that reached it), S3 received the closing sequence the other way round only after its port came back, and its first report reached S0 after that.
     - ``ring_release_early_change``
   * - Random outages under the same traffic for 8 ms per seed: 2 to 45 µs (half of them 29 µs or more, which an end can find) on one cable at a time, one way or both, with both links up, three in four of them started up to 20 µs after a test frame crossed their cable, and between them a bit error on a single test frame into a random ring port every other time. No register poll may find every ring port Forwarding, no station may receive a frame twice, and the ring must close with every port released after the last outage.
     - ``ring_release_random``
   * - A manager restart whose first closing round passed a client before the client's port failed (P = 200 µs, N = 3, R = 3, S = 124 µs, W = 16 µs). S0 is disabled for 5 µs and enabled again while a 1518-byte frame from S1 to S2 is being sent on S1's port 1, so round 1's frame of direction 1 waits there, and its frame of direction 0 passes S3 at once. Cable 2 then stops carrying frames towards S3, whose port 0 falls silent, reports test sequence 1 and comes back held once the cable carries again, before round 1's other frame crosses it with the restart flag. S3's flagged continuity frames reach S2 with their FCS complemented, so only S3's end fails. The copies of S3's report that follow the restart frame must carry test sequence 0, so only a delayed first copy can still carry 1, and the cables never delay a frame. The testbench therefore holds that copy back (S0 receives it as an aborted frame) and plays the same bytes into S0's primary once round 2, marked closed with closing round 1, has passed S3. A try counts when these steps are seen at the pins in this order, round 1 came back in both directions before round 2 started, and S0 has not closed on a newer round when the copy arrives. Up to three tries are made, with the full-size frame starting 5 and 25 µs before the enable and 4 µs after it, and none counting fails the test. S3's port 0 must then stay Blocking until a closing round newer than 1 reaches S3, no register poll may find every ring port Forwarding, and no station may receive a frame twice.
     - ``ring_restart_note``
   * - Frames queued on the secondary's side at a closing (P = 100 µs, N = 3, R = 3, S = 124 µs, W = 16 µs). The stations on port 2 of S0 and S1 send broadcasts of 64 to 200 bytes with PCP 2 (queue 1) about every 40 µs. Every other station sends back to back at line rate, seven in eight frames of 1518 bytes and the rest of 64 to 1518 bytes, two in three unicast and the rest broadcast, with the unicast frames of S0 and S1 addressed to the stations of S3. Cable 3 fails with its links, the manager opens, and the cable is repaired 150 to 300 µs later, four times (``+PURGE_CLOSINGS`` sets another count). Every ring port must start a 1518-byte data frame, sent whole or cut by an urgent frame, within 300 µs of each closing. S3 takes the closing change from S0's primary first. A frame is at risk when it leaves S2 on port 1 before S2 has shown the change there (in a continuity frame, the change or a test frame) and reaches S3 after S3 took the change, and S3 must drop it (it is not judged when another copy reached S3 first). It is a hazard frame when a copy of it crossed S0's secondary while the ring was open, and at least one closing must have one. No station may receive a frame twice or one that it sent, and broadcasts reach every station once afterwards.
     - ``ring_purge_closing``
   * - The first copy of an opening change spoiled on each link and direction that such a copy crosses, one opening each, under the traffic of ``ring_purge_closing`` except that the stations sending at line rate use frames of 64 to 600 bytes, so that every ring port starts frames often. The link of one ring port drops for 5 µs while the cable keeps carrying frames: the manager's primary (copies spoiled into S1 port 0, S2 port 0 and S3 port 0), S1's port 1 (into S3 port 1 and S2 port 1) and the manager's secondary (into S1 port 1). The spoiled frame must be the first copy of the manager's opening change on its link, and the receiver must count an FCS error. Every data frame that the receiver sends back over the spoiled link after the copy and before it shows the change there must be dropped by the switch that sent the copy (it is not judged when another copy reached that switch first). In the first five openings the open ring's line differs from the closed ring's, and in them together at least one data frame must leave the receiver back over the spoiled link between the moment the copy would have purged it and its next purge. The copies into the manager are not spoiled, because the manager made the change. No station may receive a frame twice or one that it sent.
     - ``ring_purge_lost_opening``

The tests below check single rules of the ring engine at the pins and registers, with values other than the reset ones where a rule names a register. Each also checks the layout of every ring-control frame it sees (60 bytes, zero outside the fields, a timestamp in test frames only, no flag that its type does not define) and that every relayed frame leaves its client byte for byte as it arrived, while the manager relays none.

.. list-table::
   :header-rows: 1

   * - Rule
     - Test
   * - A received topology change flushes the ring ports of every switch it reaches. A client opens the drop window of the other ring port, holds it while its relay waits behind a full-size frame and closes it W µs after the relay (W = 200 µs). A manager opens none.
     - ``ring_change_window``
   * - Test frames and topology changes that a port sends hold its open window, a relayed report does not, and a test frame sent while the window is closed opens none (P = 200 µs, W = 100 µs)
     - ``ring_window_hold``
   * - Link-down reports R times every S µs with the sequences seen at the failure, stopped by a newer opening change. Opening and closing changes R times every S µs on both manager ports and counted once per copy. Link-up reports on both ring ports with the noted sequences. Test frames flagged open while the ring is open. Ring-state causes of the manager and of a client (R = 4, S = 131 µs).
     - ``ring_report_repeats``
   * - A test frame carrying a newer opening acts as the opening change at a client: it flushes, shows the ring open, stops the link-down reports and is not counted as a received change
     - ``ring_test_stops_reports``
   * - Miss counts stop at 15, the test-loss cause is set once and again only after a return has cleared the counts (P = 50 µs, N = 2). The cable carries nothing with its links up, so both of its ends are silent, the manager has received their reports when it opens, and the cause is checked once a count has reached N.
     - ``ring_miss_saturate``
   * - A manager disabled for 5 µs, once its last round has returned, and enabled again while the clients hold a newer change sequence: the restart flag, the clients taking the restarted sequences without changing their open state, no client port silent or held and no report sent over an outage shorter than the silence count, and a later cut healed with the restarted sequences (E6)
     - ``ring_restart``
   * - Every link-down report is stale from the start of a manager until a round has returned in both directions, and that round then counts as the one that last closed the ring. The manager is off for 600 µs, so its neighbours' ports fall silent, and its enable is held for 40 µs until they hear it again, so that no flagged continuity frame reaches it after the start
     - ``ring_restart_stale``
   * - A client disabled while its link-up report cannot enter a full ring-control queue: a copy that the generator took is counted and sent, one that it did not take is neither, and no later copy follows. After the disable the ports follow ``RegPortState``, the status, sequence, miss and round-trip registers read their reset values, ``RegRingCnt`` keeps its counts and an open drop window closes at once. The manager is off meanwhile, with its port 1 forwarding a broadcast every 10 µs so that S1's port 0 is not silent. When it is enabled again, every client port that was held or silent is released and the ring closes.
     - ``ring_disable_pending``
   * - A client with its engine disabled relays the rounds, sends nothing of its own and no continuity frames, and reads 0. Enabling it blocks ports 0 and 1 for one cycle, so a full-size frame arriving then is dropped and counted once as blocked, and is not delivered at that switch, while the ring stays closed. While the client is off, a station behind it sends a broadcast every 10 µs so that its neighbours' ports are not silent, and no ring port of any switch is Disabled, reports a link down or opens the ring. After the enable its own continuity frames take over.
     - ``ring_enable_block``
   * - In one-way loss the manager's own port going down is one end, which neither opens nor flushes. The far end of that link falls silent, and its link-down report is the second end, which opens. A secondary that returns on the open ring stays Blocking and shows as returned until the ring closes.
     - ``ring_one_way_own_port``
   * - Both manager ring ports returning in one cycle, and the primary returning ahead of the secondary
     - ``ring_both_return``
   * - Restart hold of 150 µs (P = 50 µs). A manager enabled just after the core reset, one enabled 20 µs after a disable, and one whose enable was cleared during its hold and written again, each start between H - 1 and H µs after the end of the reset or the last disable, within 8 core cycles. While held, ``RegRingStatus`` reads 0x40, ``RegRingSeq`` and ``RegRingMiss`` read 0, both ring ports block broadcasts from either side, and the manager sends and counts nothing. A 0 written to ``RegRingHold`` during a hold, and an enable after the hold has passed, start it at once. Round 1 carries the restart flag each time and leaves within 3 µs of the start, or right after a continuity frame that the port had begun by then. While the manager is off, its neighbours' ports may fall silent, report and come back held, so frames may be lost from the first disable on. A prompt start that a flagged continuity frame reaches after the start opens the ring once, and the ring must close again and release the held ports.
     - ``ring_restart_hold``
   * - Frames from the CPU never hold a drop window: a client's CPU sends a directed full-size frame to a ring port every 100 µs, around a change relayed there, and the window closes W µs after the relay while CPU frames are still leaving (P = 1 ms, W = 100 µs)
     - ``ring_cpu_window``
   * - A return during the urgent round of an earlier return asks for another urgent round: the secondary returns, and the primary returns just after that round has left and before its frame is back, so the first round that the 140 µs spacing allows must be urgent again (P = 50 µs). Cable 1 delays the round's frame by 15 µs, so that S3's port toward the primary, silent while the primary was down, has heard the primary again when the frame reaches it
     - ``ring_second_return``
   * - Identical link-up copies queued behind each other: a copy waits for the generator behind a full-size frame and a relayed report for longer than S, and the next copy, due while it still waits, follows it at once on both ring ports, or right after a relayed report that took the free place first. Both copies are counted and neither is dropped. The attempts are placed from take times found by polling ``RegRingCnt``, because the repeat timer may end up to 1 µs early, and from latencies of a relayed report and a full-size frame. A latency is measured again when its frame started within 2 µs of the frame before it on S1's port 0, because it may have waited behind a continuity frame, and the report's latency runs from its SFD at S1, because S2's continuity frames on the same line can start it late. A relayed report that reaches the queue after a take is refused at the held place, that attempt is not counted, and two attempts must reach the wait (S = 124 µs). The manager is off, with its port 1 forwarding a broadcast every 10 µs so that S1's port 0 is not silent, and S2's copies are judged by their arrival at S1, because they can wait behind continuity frames.
     - ``ring_queued_copies``
   * - A client disabled while its generator holds a place for a link-up copy: the disable ends a few cycles after the take, found by polling ``RegRingCnt``, and a relayed report reaches port 0's queue about 20 cycles after the take, before the copy. The hold is dropped, so the report is sent, and the copy is counted once, refused on port 0 as a tail drop and sent on port 1 only. While it looks for the take with the engine enabled, the same run shows that a report reaching the queue just after a take is dropped at the held place and one just before it is sent ahead of the copy (S = 124 µs). S0 and S2 are off, and stations behind them send a broadcast every 10 µs so that S1's ring ports are not silent. S2's broadcasts pause for 20 µs before each report, so that the report reaches S1 on a free line.
     - ``ring_disable_hold``
   * - Link continuity on cable 2 (S2 port 1 to S3 port 0) with both links up: the cable carries no frames, damages every frame, or carries nothing from S2 to S3 only. Both ends show silent and are Disabled: an end that hears nothing 29 to 31 µs after the last frame or at the second damaged frame, and in the one-way case the end that still hears frames at the first continuity frame flagged by its neighbour. The manager opens on the ends' reports and sends its change R = 3 times, or fewer when the closing change replaces the last copies. The cable works again 150 µs after the opening with its links still up, and a 64-byte broadcast from every station at that moment reaches every other station once. Each silent end comes back held, the manager closes once, and the held ends are released (P = 100 µs, N = 3, S = 124 µs, W = 16 µs).
     - ``ring_silent_repair``, ``ring_silent_errors``, ``ring_silent_one_way``

Two rules are not reached by any ring test. The limit of 16,384 rounds after which no link-down report is stale needs about 0.8 s of rounds at the shortest interval. A manager that holds its windows while a change it has decided waits for the generator is seen at the pins only when the change waits behind the manager's own previous copy while that copy is handed to the MAC, at most one 64-byte frame time, because an urgent change replaces a waiting copy that is not urgent and test frames take their place at once. The hold then differs from none only with W below that wait and a data frame arriving in those few microseconds. ``ring_queued_copies`` reaches copies queued behind one another by a wait longer than S, not by a repeat that falls due in the same core cycle as a link failure, which the pins cannot place. The ring engine's unit testbench checks both rules instead, in ``stale_age`` and ``held_change_windows``. The generator's assertions also check in every run that no hold outlives a disable.

Two tests run the manager alone on ``tb_single``, where ports 0 and 1 lead to end stations, so no test frame comes back and every round loses both frames. The rounds, their urgency, their flags and the loss state then follow from the test-round rules alone, and the tests check each round at the pins. The ring state is polled every microsecond, and any state but closed before the loss state fails the test, because test-frame loss alone never opens the ring.

.. list-table::
   :header-rows: 1

   * - Rule
     - Test
   * - With N = 8 and P = 50 µs the state becomes loss at the end of round 5, the first urgent round that brings the shared count to N. Round 2 is urgent, rounds 3 and 4 start within 140 µs of it and are not, and an urgent round lasts 60 µs. Every round carries the restart flag, urgent rounds carry the locate flag, and from round 6 on every round carries the locate flag and flag bit 0. For 400 µs in the loss state the secondary stays Blocking and no topology change leaves. ``RegRingStatus`` reads 0x003, the test-loss cause is set and the state-change cause is not, and ``RegRingCnt`` 15 counts one entry. Port 0's link then goes down, and the opening change leaves port 1 within 10 µs, with the secondary Forwarding and a continuity frame carrying the new sequence ahead of it.
     - ``ring_threshold_eight``
   * - With P = 20,000 µs round 2 starts P after round 1 and is urgent, so it ends P/2 later in the loss state. No round has returned, so link-down reports into port 1 with flag bit 3, with test sequence 1 and with test sequence 3 are counted as stale and leave the state as it was, and one with test sequence 2 (the first locate round and the current round) opens the ring. The opening change goes out R times, S apart, each copy with a continuity frame carrying its sequence in the 20 µs before it, and the counters show two rounds sent, four frames lost, four reports received, three of them stale, one loss state and one opening.
     - ``ring_interval_max``

Seven tests check link continuity on ``tb_single``. There the testbench plays the two ring neighbours, sending a continuity frame into each ring port every 10 µs, and stops one of them to make a port silent. The timing bounds at the pins follow from the 10 µs and 30 µs counts of the engine, which end up to 1 µs early, with 2 µs allowed from a handover to the MAC to the SFD at the pins.

.. list-table::
   :header-rows: 1

   * - Rule
     - Test
   * - No frame leaves any port for 50 µs with the engine disabled. A client with nothing to send puts continuity frames on ports 0 and 1 only, the first 9 to 12 µs after the enable, each 64 bytes with the specified layout, at least 9 µs after the SFD of the frame before and with no idle gap at the pins over 12 µs. A manager sends them between its test frames, and a manager in its restart hold sends them alone, with ``RegRingStatus`` at 0x40 and both ring ports Blocking although nothing arrives on them. Continuity frames are not relayed and count in no ``RegRingCnt`` counter.
     - ``link_frames``
   * - A full-size frame keeps a ring port heard while it arrives. A client ring port that then receives nothing turns silent 29 to 31 µs after the end of that frame: it shows in ``RegRingStatus``, is Disabled, and the client flushes ports 0 and 1 and sends one link-down report on port 1. A data frame into the silent port is counted as blocked and ends the silence, and the port returns held with link-up reports on both ring ports. A link-down and an RMII reset each end the silence, and after the link returns the port turns silent again 29 to 31 µs later. The client never receives a test frame, so every link-down report carries flag bit 3 and sequence 0. Each of the three failures sends one report at once, and the next failure replaces its repeats. The repeats of the last one fall due while the port is back, so they are dropped, and ``RegRingCnt`` counts three reports in all.
     - ``link_silence``
   * - Bad, good, bad and good frames leave a port heard, as do two aborted frames. Bad, aborted, bad makes it silent, and so do two bad frames in a row and an RX_ER frame, a runt and a bad frame, while an RX_ER frame and a runt do not. Each time the next good frame brings it back held. The FCS and aborted counters of the MAC count the frames.
     - ``link_errors``
   * - A port that hears nothing sends its continuity frames with flag bit 0 set, and without it again once it has heard a good frame. A flagged continuity frame makes the receiving port silent although it hears, more flagged frames and a good data frame (counted as blocked) do not end that, the port's own continuity frames stay unflagged, and the client reports the port on the other ring port with flag bit 3 and sequence 0. A test frame with the locate flag from another station that arrives on the silent port brings no report within 15 µs. One that arrives on the other port is answered within 15 µs by a report of the silent port without flag bit 3 and with the frame's two sequences, and a station learned before it is still in the table. An unflagged continuity frame brings the port back held.
     - ``link_flagged``
   * - Three CPU frames go back to back to local port 3, and its RMII domain is reset for 4 µs at an instant 0 to 426 core cycles after the first of them starts at the pins, in steps of 6 cycles (72 resets), so that some resets fall while the port holds a frame taken from its queue that has not yet reached the pins. No frame may start at the pins after a reset ends until the one queued 15 µs later, which must be the first. The same 72 resets of client ring port 0, with the engine enabled afresh before each, leave the port held (``RegRingStatus`` bit 4), and no data frame may leave it after the reset, not even the one queued later. The test takes the 4 µs of reset to be long enough for the port to discard the frames waiting in its queue, which the specification does not time.
     - ``link_reset_taken``
   * - A manager's primary port 0, whose secondary stays Blocking because another manager's test frames arrive on port 1, and which enters the loss state at the end of its urgent round 2 and stays there, gets a 64-byte CPU frame every 5 µs, more than it can send. It is made deaf eight times, and each time a good frame ends the deafness at an instant placed 0 to 10.5 µs after a flagged continuity frame started. The next frame that the port starts after the one in progress at that moment (a flagged continuity frame starting up to 2 µs after the good frame ends counts as in progress) must be an unflagged continuity frame, starting within 3 µs of the end of the good frame or of the frame in progress, and a data frame must follow it at once, or behind one ring-control frame, which shows that the queue competed with it. No data frame leaves the port while it is silent, and it is Forwarding again afterwards, with the manager still in the loss state (``RegRingStatus`` 0x007).
     - ``link_unflag_busy``
   * - A client ring port 0, idle for nearly 10 µs, gets a CPU frame and an urgent frame relayed from port 1 at instants swept over 5 µs around the start of its next continuity frame (80 cases, urgent test frames and then link-down reports). Every urgent frame must go from its SFD at port 1 to its SFD at port 0 within 13.5 µs, the figure that the test-round rules give for a hop with a continuity frame ahead. When the urgent frame had ended at port 1 before that continuity frame started, no data frame ending with the complemented FCS may come between the two. Data frames cut by an urgent test frame must still arrive whole, and at least one case must have the urgent frame queued before a continuity frame just ahead of it started.
     - ``link_urgent_wait``

Two more ring tests reach rules that the tests above pass by:

.. list-table::
   :header-rows: 1

   * - Rule
     - Test
   * - Four lost test frames of direction 1 put the manager into one-way loss at the end of the second urgent round, and the next round, which carries the locate flag and returns both ways, ends the loss state without a topology change. The rounds after it carry no flag.
     - ``ring_one_way_heals``
   * - A client port held after a repair whose link fails again stops being held, without an interrupt, and the next repair closes the ring
     - ``ring_held_port_fails``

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
   * - A held port is never released after its link-up report is lost. The reports are spoiled into the manager as aborts, because two in a row with an FCS error would make its port silent
     - ``ring_lost_link_up``
   * - One-way loss never ends after a second break
     - ``ring_one_way_second_break``
   * - Two urgent test frames dropped behind late test frames being sent open an intact ring. Continuity frames move the data frames' ends and the urgent frames by up to a 64-byte frame time, so ten attempts cover 15 µs of instants.
     - ``ring_model_test_cut``
   * - A frame queued at a neighbour before a topology change whose first copy was lost reaches the manager's secondary after W alone would have closed its window. The window still waits for the neighbour to show the change, so the frame is dropped there and counted in ``RegRingCnt`` 14, and it reaches neither its source nor a second time S0's other station.
     - ``ring_model_lost_change``
   * - A test frame sent before a manager restart releases a held port at a client
     - ``ring_model_restart_hold``
   * - A link-down report written before a manager restart opens the restarted ring. Cable 2 flaps 5 µs after the manager is disabled, before its neighbours find it silent, so both ends report it, and the neighbours then report their own silent ports. The manager is enabled 400 µs after the disable with a hold of 500 µs, so its continuity frames bring the neighbours back held before it starts, and the second copies of the cable 2 reports, written before the restart, reach it between its start and the return of round 1. No round before the return of round 1 may carry the locate flag. Every report received after the start must be stale, the third copies must carry the restart frame's sequences with the test sequence one less, and the ring stays closed. The change that closes the ring on the link-up reports repeats every 500 µs here, and each copy reopens the drop windows, so the broadcasts at the end wait until no change or report has left a ring port for 660 µs.
     - ``ring_model_restart_reports``

``tb_ring_engine`` (``dv/unit/ring``) checks one engine at a time against the transaction-level model of ``dv/model/lrs_ring_engine_model.svh``, with the microsecond tick every 4 cycles, in directed manager and client tests and random rounds. It also runs a protocol ring of four engines joined by behavioural links that relay, stamp, lose frames and cut links, with the invariants checked every cycle and a settling bound after the last link event. The ring fails a run when every ring port forwards while every link carries frames in one direction, and it counts one error for each time this happens.

The testbench drives the engine's ``rx_busy_i`` as the switch does: high while a frame arrives on the port, up to the cycle before the engine gets it (in the ring from a frame time before), and in the cycle in which the port's link comes up. A flagged link-down report that the generator takes while its port is up or receiving fails the run at once.

The directed tests below each check one rule of the ring engine section, with every request, pulse and status field compared against the model and the rule's outcome also checked directly.

.. list-table::
   :header-rows: 1

   * - Rule
     - Test
   * - A client's first test frame after its enable sets both sequences, whatever their values (65,517 and 65,500 here, which compare older than the 0 of the enable). It moves the client's topology-change sequence, so it flushes once and opens the window of the other port, and it leaves the ring state closed, although it is marked open. The link-down report after it carries its sequences.
     - ``client_first_test``
   * - The first test frame, marked closed with a closing round newer than the note, reaches a client with a held port and link-down reports still repeating. The port is noted again and stays held, and the frame flushes once. A later frame closed by round 6 (the new note) leaves it held, and a change with closing round 7 releases it.
     - ``client_first_test_held``
   * - A link-up report noted at round 0 is ignored one round and 16,383 rounds after the closing round 1, and answered after 16,384
     - ``stale_age``
   * - A closing return and a fresh link-down report 2 cycles before to 5 cycles after it. The report in the close step (the cycle after the return) wins and the ring stays open, and one after it is judged against the new close.
     - ``return_report_meeting``
   * - A port that returns again during the urgent round of its first return asks for another urgent round, which the 140 µs spacing places two rounds later, on either port
     - ``second_return``
   * - Link-down reports from before a manager restart are stale until round 1 has returned both ways, and one older than round 1 stays stale after it
     - ``restart_reports_manager``
   * - A client repeating link-down reports behind a stalled generator gets a restart frame: the offered copy keeps its sequences and the copies behind it and every later one carry the new ones
     - ``restart_reports_client``
   * - A held client port is released by a release naming an older round after 16,384 rounds and not after 16,383, and after 32,770 rounds, when the failed round compares older than the note across the wrap
     - ``held_wrap``
   * - A test frame marked closed releases a held port only with a closing round newer than its noted test sequence, whether or not it acts as a change: the noted round, an older one and a newer one in an open frame leave it held
     - ``closed_test_release``
   * - A closed manager ignores a link-up report noted before its closing round, also with its new topology-change sequence in bytes 18 and 19, answers one noted at the closing round, lets the closing change withdraw a round asked for during the report's round, and its link-up round becomes the closing round that its changes carry
     - ``link_up_answers``
   * - A normal round and then a link-up report's urgent round, which carries the locate flag, lose both frames on a closed manager (N = 3). A report that answers the round opens the ring during it, and at its end the release naming the round goes out R times after the opening change, with the topology-change sequence stepped once for each. Without the answer the round ends in the loss state and no change is sent.
     - ``link_up_opening_release``
   * - A cut elsewhere in the ring whose first reports are lost (P = 100 µs, N = 3, primary on port 0 and on port 1). The normal round after the cut loses both frames, the urgent round carries the locate flag, and its answer opens the ring within 320 µs of the cut. The opening change goes out R times S apart, and the first round back both ways closes the ring.
     - ``manager_cut``
   * - With P = 50 µs and N = 2, a normal round that loses both frames leaves the ring closed, and the urgent round after it enters the loss state. While every round is lost, urgent rounds come every third round, every round carries the locate flag, and the secondary stays Blocking.
     - ``manager_urgent_only``
   * - A primary that returns while the ring is broken elsewhere stays Blocking and marked through a failed urgent round with no port known to be Disabled, and is freed by the next failed urgent round answered by a report on it
     - ``manager_own_port``
   * - An open manager's link-up round carries the locate flag, and a report answering it makes the failed round send the release naming it
     - ``manager_link_up``
   * - Loss while another manager is seen enters the loss state, and a report then does not open the ring. The report is kept, and the ring opens when the bit clears N × P after the last such frame.
     - ``manager_other``
   * - Loss in both directions: the loss state with bit 3 clear, one count in ``RegRingCnt`` 15 and the test-loss cause, the secondary Blocking and every round located for 300 µs. A round back both ways ends it with no topology change, and a second entry is counted and opened by one report.
     - ``loss_both_ways``
   * - One-way loss stays in the loss state on two reports from one end. When both directions stop on an urgent round it turns into loss in both directions with no new entry, and it opens then if an end had reported, otherwise on the next report.
     - ``loss_one_way``
   * - In one-way loss a round's frame comes back on port 0, port 0 goes down, and the other frame comes back on port 1. The round is back both ways with a manager port down, so the loss state stays, and a report from a second end opens the ring.
     - ``loss_return_port_down``
   * - A cut's first report is older than the last close and stale. The normal round after the cut carries no locate flag, the urgent round does, and the report that answers it with the round's sequences opens the ring within 320 µs of the cut.
     - ``locate_finds_link``
   * - A client with port 1 Disabled answers a locate frame with R reports carrying the frame's test and topology-change sequences (a topology-change sequence older than its own here), in place of the failure's reports still repeating, and flushes nothing. A locate frame on the Disabled port itself, a frame without the flag, or both ports up, gets no report.
     - ``client_locate``
   * - An open manager's link-up round fails both ways with no port known to be Disabled, again with a report older than the round, and again with a flagged report on the round's own sequence: no release. With its own port Disabled at the round's end the release goes out.
     - ``release_needs_indication``
   * - A closed manager takes a report with flag bit 3 and sequences 0 as current, while the same report without the flag is stale, also with one such report from each end of a link.
     - ``flagged_report_manager``
   * - A client whose port fails before its first test frame sends flag bit 3 with sequences 0. After the first test frame its copies carry that frame's sequences, the test sequence one less, without the flag.
     - ``flagged_report_client``
   * - A flagged copy due while a data frame arrives on its Disabled port is taken after the frame. One due while the first test frame arrives there is taken after it with that frame's sequences and no flag. One whose port comes up while the generator is held is dropped, and so are the copies due while the port is up, none of them counted.
     - ``flagged_report_gate``
   * - Before its first test frame a client with a held port and a failed port gets a change marked closed and a newer one marked open. The port stays held and all R reports of the failure go out. After the first test frame a newer closed change releases the port.
     - ``change_before_first_test``
   * - During a manager's restart a report before any locate round, a flagged report, and reports on rounds before the first locate round and after the current one are stale. One on the first locate round opens the ring.
     - ``restart_range``
   * - Restart hold of 300 µs: an early enable, a late one, a disable of one cycle and one during the wait, the hold raised and lowered during the wait and written 0, raised while running, a client, and an enable right after a core reset
     - ``restart_hold``
   * - A manager decides a topology change (an opening on a port down or on the answer to a locate round, and a closing) while the generator is held back, once for a wait below W and once for a wait past S = 150 µs and P = 100 µs, both drawn from the seed. Both drop windows stay open with the start of the decision until the change is taken, and the change taken is the one the model decided. The windows come from the window unit, fed by the engine and by a busy hold of 2 to 30 µs for every test frame and change taken, and are compared in every cycle with a window model that closes W µs after the last hold (W = 8 to 24 µs, R = 2)
     - ``held_change_windows``
   * - A closing change waits, and a port goes down during the wait, which decides an opening. The windows stay open from the closing decision to the take of the opening with the start of the first decision, the opening is taken, and no copy of the closing change other than the one already offered is taken. The specification has the offered copy sent, but the test and the model accept either outcome.
     - ``replaced_change_windows``
   * - The closing round is 0 until the restart ends, test frames and every change carry it, a closing and a link-up round on a closed ring set it, and the end of the loss state does not
     - ``closing_round_frames``
   * - A closed change frees a held port only with a closing round newer than the note, also when its topology-change sequence is newer than the noted one
     - ``closed_change_release``
   * - After 16,384 rounds any closing frees a held port, also one whose closing round is the note
     - ``closed_change_old_note``
   * - Every flush asks for a continuity frame on each ring port whose link is up, 1 to 16 cycles later (also checked on every flush of every test)
     - ``echo_after_flush``
   * - A first or restart test frame flushes and opens the other port's window only when it moves the client's sequence, older or newer. A restart frame ends every wait, and its own starts again.
     - ``restart_moves_sequence``
   * - A restart frame releases no held port, even marked closed with a newer change and closing round
     - ``restart_releases_nothing``
   * - Round 1 of a restarted manager passes a client on one port, and the other port fails and comes back held with round 1 noted. The other frame of round 1 then arrives through the held port and leaves the note at 1, which its link-up repeats carry. Round 2 with closing round 1 and the link-up round 3 leave the port held, and the closing change with closing round 3 releases it. The test runs with round 1 taken first on port 0 and on port 1.
     - ``restart_same_round_note``
   * - A client has taken restart round 1 and holds a port noted 1. The frame of restart round 2 arrives through the held port, the first of that round at the client, so the port is noted 1 as before. A test frame with closing round 1 leaves it held and one with closing round 2 releases it, with either port held.
     - ``restart_newer_round_note``
   * - Continuity frames, changes and test frames show a sequence, reports do not. A wait ends only with the last shown value between the change and the switch's own, every frame replaces the value, and nothing is known after an enable.
     - ``neighbour_shown``
   * - A manager's opening makes both ports wait. A port whose neighbour does not show the change keeps its window open, and it closes W after the neighbour shows it
     - ``manager_window_wait``
   * - A client's wait ends when its port becomes Disabled and when the engine is disabled
     - ``client_wait_ends``
   * - A released client port opens its window and waits for the client's sequence
     - ``release_waits``
   * - A manager's returned primary opens its window and waits when it first forwards, when the secondary comes up later or was up first, and so does a secondary whose mark cleared while another manager blocked it
     - ``return_waits``, ``return_waits_other``
   * - Ring of four: round u passes client 2, its port 1 falls silent and comes back held before the closing change of u reaches it, and the report carrying u opens the ring after the closing. The port must still be held then, so the ring is never a loop.
     - ``late_report_after_return``
   * - Ring of four: 40 outages of 2 to 45 us, one way or both, some just after a round crossed the link, with ends that fall silent, single lost test frames and reports. The ring is never whole with every ring port forwarding and settles after the last outage.
     - ``random_silent_outages``

The ring of four runs these scenarios after the cuts, flaps and one-way faults:

.. list-table::
   :header-rows: 1

   * - Scenario
     - Scenario name
   * - A normal round loses one frame on link 0 and the next urgent round both frames on link 1, each direction for at most 20 µs. The manager enters the loss state, never opens, and is closed again after three rounds.
     - ``short outages cost an urgent round its test frames``
   * - Link 2 is cut and restored, so its ends are held. Outages on link 1 lose the link-up round while every link is up, and no release may go out and both ends stay held until a later round closes the ring. With link 0 cut at the round's start instead, the release goes out and frees them.
     - ``failed link-up round``
   * - Clients 2 and 3 are disabled for 5 µs, 60 µs after a round has passed them, and link 2 between them goes down 20 µs after the enable. Their flagged reports open the ring within 200 µs.
     - ``clients 2 and 3 restarted``
   * - 30 draws of outages of 4 to 28 µs on one to three links, in one or both directions, most of them across a round's start, half of them in runs that lose whole rounds up to an urgent one, and a cut of 40 to 150 µs now and then. No loop may form, the manager must enter the loss state at least once, and the ring must settle after the last fault with no port held or blocked.
     - ``random outages``

Holding the generator past the end of a round reaches two more cases, which the finer points of the ring engine section settle: a round's test frame that the engine offered to the generator before the round ended is still sent late, one that it had not offered is left out, and a test frame carries the ring state and topology-change sequence of the moment it is offered. The model still accepts a late frame sent or left out, and either its round's state or that of its take, so these tests do not check the two rules. In the runs made so far, the engine left such a frame out and wrote the state of the take.

The formal target (``dv/formal``) proves the FDB flush bound, the ring-control queue's places and order (a place held for the generator included), and the manager's single blocking port, and checks the queue manager's cells to a bounded depth. Its checkers are also bound into ``tb_fdb``, ``tb_egress``, ``tb_qm`` and ``tb_ring_engine``.

Coverage
--------

Verilator counts line and branch coverage in every run of ``make test`` that it makes, unit testbenches and top-level tests alike, and ``make coverage`` merges those runs. The target is 90% of the lines and 90% of the branches of the RTL, in total and in every unit folder under ``rtl/``. Code that synthesis never reads and arms that no input can reach are excluded, each with its reason, in ``dv/coverage/exclusions``. ``dv/coverage/README.rst`` describes how the points are counted and gives the latest figures.

The cases of this plan that a few RTL signals can show have a cover property, and each of them must be hit within one run of the target. ``WindowDropCounted`` sits in the register file. The others are in ``dv/coverage/lrs_cover_points.sv``, which the Verilator builds of the two harnesses bind into the RTL and into ``tb_ring``. The file list of ``tb_ring_engine`` names the file too, so its runs count the points of the ring engine as well, and ``ChangeWaitsPastWindow``, which no top-level test reaches, is counted there alone. The points of the manager and the client count only while the engine is enabled.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Aimed at by
   * - ``ChangeWaitsPastWindow``
     - A manager's topology change is offered to the generator and not taken for longer than W
     - ``held_change_windows``
   * - ``OpenedOnLinkReport``
     - A closed manager opens on a link-down report that is not stale
     - ``ring_link_down_heal``
   * - ``OpenedOnOwnLink``
     - A closed manager opens because one of its own ring ports became Disabled
     - ``ring_manager_port_reset``
   * - ``LossEntered``
     - A closed manager enters the loss state in both directions
     - ``ring_two_managers``
   * - ``OneWayLossEntered``
     - A closed manager enters one-way loss
     - ``ring_one_way``
   * - ``OneWayOpenedOnTwoEnds``
     - A manager in one-way loss opens on the indication of a second end
     - ``ring_one_way``
   * - ``LossEnded``
     - A round returns both ways and ends the loss state
     - ``ring_one_way_heals``
   * - ``ClosedAfterOpen``
     - An open manager closes after a round started after the opening returned both ways
     - ``ring_link_down_heal``
   * - ``ClosedByLinkUpRound``
     - A closed manager's urgent round after a link-up report returns both ways and sends a closing change
     - ``ring_flap_flush``
   * - ``ReleaseAfterFailedRound``
     - An open manager's round after a link-up report comes back in neither direction, and the manager sends a release
     - ``ring_two_cuts``
   * - ``SingleLossBelowThreshold``
     - A test frame returns while the shared count is above zero and below N
     - ``ring_single_loss``
   * - ``LossAtThresholdTwo``, ``LossAtThresholdEight``
     - A count reaches N at the end of a round, with N = 2 and with N = 8
     - ``ring_miss_saturate``, ``ring_threshold_eight``
   * - ``RoundAtInterval50us``, ``RoundAtInterval20ms``
     - A round after the first starts, with P = 50 µs and with P = 20,000 µs
     - ``ring_reserve``, ``ring_interval_max``
   * - ``UpReportDuringChange``
     - A link-up report reaches an open manager while its opening change is still repeated
     - ``ring_flap_flush``
   * - ``StaleReportIgnored``
     - A manager takes a link-down report as stale
     - ``ring_stale_report``
   * - ``OtherManagerSeen``
     - A manager receives a test frame of another manager
     - ``ring_two_managers``
   * - ``LateTestFrame``
     - An own test frame returns after its round
     - ``ring_late_test``
   * - ``CloseHeldByPortDown``
     - Both frames of a round return to an open manager while one of its ring ports is down
     - ``ring_close_port_down``
   * - ``RoundTripMeasured``
     - A round trip is measured
     - ``ring_rtt``
   * - ``PortHeldOnReturn``
     - A client ring port leaves Disabled and is held
     - ``ring_link_down_heal``
   * - ``HeldPortFails``
     - A held client port goes down and stops being held
     - ``ring_held_port_fails``
   * - ``ClosedChangeReleasesPort``
     - A topology change marked closed and newer than the noted sequence releases a held port
     - ``ring_link_down_heal``
   * - ``ReleaseFlagReleasesPort``
     - A release newer than the noted test sequence releases a held port
     - ``ring_two_cuts``
   * - ``TestFrameReleasesPort``
     - A test frame releases a held port
     - ``ring_test_carries_change``
   * - ``OpenChangeStopsReports``
     - A newer opening change stops the link-down reports of a client
     - ``ring_link_down_heal``
   * - ``UrgentCutAborts``
     - An urgent frame cuts a data frame after some of its words went to the MAC
     - ``ring_abort_resend``
   * - ``HeldFrameResent``
     - A cut data frame is sent again
     - ``ring_abort_resend``
   * - ``HeldFrameDiscarded``
     - A cut data frame is discarded because a flush made it stale
     - ``ring_abort_resend``
   * - ``RingTestReplaced``
     - A waiting test frame in a ring-control queue is replaced
     - ``ring_urgent_replace``
   * - ``WindowDropCounted``
     - A data frame is dropped in a drop window and counted
     - ``ring_open_window``
   * - ``QueuedFrameFlushed``
     - A queued data frame is discarded because a flush made it stale
     - ``ring_relearn``
   * - ``RingLinkUpInFlush``
     - A ring link comes up while the FDB flush cleanup is still pending
     - ``ring_flap_flush``
   * - ``TwoSegmentsDown``
     - Four ring ports of ``tb_ring`` show link down at once
     - ``ring_two_cuts``
   * - ``RingCellFromReserve``
     - A ring-control cell is granted with at most the reserved eight cells free
     - ``ring_reserve``, ``reserve_full``
   * - ``DataCellRefused``, ``TailDrop``, ``LearnTableFull``, ``CpuRingOverflow``
     - A data cell refused by the reserve, a tail drop, a learn refused by a full set, a CPU ring overflow
     - ``buffer_full``, ``tail_drop``, ``learn_full``, ``cpu_ring``

The third column names the test written for the case. A point may be hit by other tests too, and the summary of ``make coverage`` gives the hits of each point over all runs. ``ring_false_open``, ``ring_window_without_relay`` and ``ring_duplicates`` check that something never happens, which the tests and the ring checkers do themselves, so they have no cover point. Neither have the cases that need a sequence over several events or switches (``ring_lost_changes``, ``ring_test_slot``, ``ring_lost_link_up``, the port resets of ``ring_manager_port_reset`` and ``ring_secondary_reset``), the targets that the tests measure (320 µs, 200 µs, ±2 cycles, line rate) and the other unit testbench cases.
