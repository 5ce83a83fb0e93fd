Design review
=============

The plan was reviewed twice before its units were written, by reviewers who had only the requirements and the plan. Each finding below was shown with a concrete case. The fix is part of the specification, and the last column names the test or run that covers it. 

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A ring link drops and returns while the manager is flushing. The returning port is held, the topology change for the opening arrives with a newer sequence and releases it, and the closed ring then has no blocking port.
     - high
     - A held port is released only by a topology change marked closed whose sequence is newer than the one noted at link-up.
     - ``ring_flap_flush``, ``tb_ring_engine`` client release rules
   * - R2
     - Two ring links fail and one is repaired, or every repeat of a closing topology change is lost. No test frame returns, and a held port stays blocked for good.
     - high
     - Test frames carry the manager state and the last topology-change sequence. While the ring is open, a link-up report triggers a test round, after which ports held since before it are released.
     - ``ring_two_cuts``, ``ring_lost_changes``, ``ring_lost_link_up``
   * - R3
     - A link-down report waits behind a 1522-byte frame on each of three hops and the heal takes about 390 µs against 200 µs.
     - high
     - Link-down reports and opening topology changes abort the data frame in progress, which is sent again from its head cell. Clients flush when they relay a link-down report.
     - ``ring_link_down_heal``, ``ring_abort_resend``, ``tb_egress`` cut and resend
   * - R4
     - With P = 100 µs, N = 3 and 1522-byte frames on every hop, test frames return late, so an intact ring is opened, and after a real cut late returns delay detection.
     - high
     - The interval is chosen from the largest data frame on the ring, the targets are measured under the stated traffic, and urgent test pairs after a miss (S1 below) bound the round trip.
     - ``ring_cut_timing``, ``ring_false_open``, ``ring_false_open_fast``
   * - R5
     - After a flush, frames from station X still queued upstream arrive on the old port and learn X there again.
     - high
     - Every topology-change frame flushes and purges the ring ports' queues. Queue entries carry the egress port's epoch and are discarded at dequeue after a flush. A learn writes the epoch it read.
     - FDB: ``tb_fdb`` learn racing a flush. Purge at dequeue: ``flush_queued``. Purge at enqueue: ``tb_cls``. Ring: ``ring_relearn``.
   * - R6
     - A broadcast copy still travelling towards the blocked port arrives after the ring opens, or a queued copy crosses a released link after the topology change, and a station receives the frame twice.
     - high
     - Purge on every topology change, urgent abort, and the port that sent a topology change drops data started before its neighbour purged.
     - No-duplicate scoreboard in ``ring_random`` and in every ring test, ``ring_duplicates``, ``ring_open_window``, ``ring_window_without_relay``
   * - R7
     - Two switches are set up as managers, each consumes the other's test frames and both open their secondary ports on a closed ring.
     - high
     - Role and protocol registers change only while the ring engine is disabled. A manager that sees another manager's test frame raises an interrupt and keeps its secondary blocking.
     - ``ring_two_managers``
   * - R8
     - Bit errors in one direction only are never detected, because any returning test frame clears the shared miss count.
     - medium
     - A miss count per direction besides the shared count, with the one-way rule of S3 below.
     - ``ring_one_way``, ``tb_ring_engine`` per-direction counts
   * - R9
     - A flapping link or repeated software flushes wrap a port's epoch onto entries the scrub has not reached yet, and stale entries come back.
     - medium
     - A flush that would wrap the epoch puts the port in an all-dead state with learning refused, ended as S5 below states.
     - ``tb_fdb`` back-to-back flushes, formal ``dead_wants_scrub``
   * - R10
     - A scrub that clears one way per visit leaves three dead entries in a set, and aging then takes up to eight periods.
     - medium
     - The scrub invalidates any subset of the four ways in one write, one macro per way.
     - ``tb_fdb`` scrub of a set with four dead ways
   * - R11
     - P = 50 µs, full buffer, ring links busy with 1522-byte frames: six relayed test frames and two receptions take all eight reserved cells and the topology change is dropped.
     - medium
     - A ring-control queue holds at most two frames, one of them a test frame. The engine waits for queue space. Repeats are spaced by a maximum frame time. The reserve budget is 7 of 8 cells.
     - Queue limits: ``tb_egress`` and ``ring_queue_limit``. Reserve under a full buffer: ``tb_qm``. Ring case: ``ring_reserve``.
   * - R12
     - One lookup-and-learn request reads two sets when the source and destination hash apart.
     - low
     - Stated in the specification. The request budget is far below the pipeline's capacity.
     - ``tb_fdb`` random traffic

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - P = 100 µs, N = 3, intact and idle ring. A burst starts and a 1522-byte frame leaves just ahead of the test frame on each of four hops in both directions. The round trip grows to about 520 µs, four misses are counted, and the manager opens a healthy ring, so broadcasts loop.
     - high
     - After a missed interval the next test pair is urgent and aborts data on every hop. Urgent pairs are spaced by at least 130 µs, and the ring opens on test loss only if an urgent frame is lost too.
     - ``ring_false_open``, ``tb_ring_engine`` urgent rounds
   * - S2
     - P = 20 ms. A client's RMII domain facing its neighbour is reset just after a test frame passed. The manager opens on the link-down report, and then the old test frame arrives on its secondary and closes the ring again while the client's port is still down. The cut-off switches wait about 40 ms.
     - high
     - While the ring is open, only a test frame whose sequence was issued after the opening can close it.
     - ``ring_late_test``
   * - S3
     - One direction of a ring link stops carrying frames while both PHYs stay up. The per-direction count opens the ring and a broadcast circulates in the working direction, then the ring closes and opens again for as long as the fault lasts.
     - high
     - On one-way loss the secondary stays blocking and an interrupt is raised until the faulty link is disabled at both ends. The ring closes only when both directions return.
     - ``ring_one_way``, ``ring_one_way_second_break``
   * - S4
     - The manager's primary RMII domain is reset alone on a closed ring. The manager opens, and when the reset ends the primary comes back forwarding while its neighbour never saw a link change, so every port forwards for up to 20 ms.
     - high
     - A returning manager ring port comes up blocking and forwards only once the secondary blocks, or once a test round sent after its return has failed.
     - ``ring_manager_port_reset``, ``ring_secondary_reset``
   * - S5
     - 2-bit epoch, port 0 at epoch 3 while the scrub is at set 300. Station X in set 10 is live. A fourth flush enters the all-dead state, the pass ends at set 511 and the state ends, and X is live again on the flushed port.
     - high
     - The all-dead state ends only after a complete scrub pass that started after the port's latest flush. A further flush during the state restarts the requirement.
     - ``tb_fdb`` epoch wrap, formal ``dead_ends_after_pass``
   * - S6
     - A lookup returns port 0 at epoch 5 and a flush two cycles later makes it 6. The frame is enqueued recording 6 and goes to the stale port. Separately, a frame aborted by an urgent frame after a flush is resent without a check.
     - high
     - The queue entry records the epoch returned by the lookup. An aborted frame is checked again before it is resent.
     - First case: ``tb_cls`` (epochs taken from the lookup), ``tb_egress`` (epoch recorded at enqueue is the lookup's) and ``flush_queued``. Resend: ``tb_egress`` and ``ring_abort_resend``

Review of the RTL
-----------------

Once the data path ran at the top level, its RTL was read against the specification by reviewers looking for faults they could show with a directed simulation. Each row was confirmed that way before it was fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - The core stops reading a MAC's receive FIFO, one frame leaves it exactly full and the next overflows on its first word. The next frame's end entries are lost, and in one ordering its last word is paired with the previous frame's status and delivered as a good one-word frame.
     - high
     - A frame is dropped whole at its SFD when the FIFO cannot take one word and the three end entries, and the drop crosses to the core as a Gray count added to the overflow counter.
     - ``tb_mac`` overflow at the SFD
   * - V2
     - A core reset while a short frame's padding is on the wire lets the padding and a good FCS out.
     - medium
     - The transmitter checks for a held FIFO at every byte and ends the frame with the complemented FCS.
     - ``tb_mac`` core reset in the padding
   * - V3
     - RX_ER on the SFD dibit is ignored.
     - low
     - The SFD dibit's RX_ER marks the frame.
     - ``tb_mac``
   * - V4
     - After 16 flushes of a port in a row, frames queued before them match the wrapped epoch and are sent.
     - high
     - Each egress unit marks the frames queued at every flush of its port as stale, besides comparing epochs.
     - ``tb_egress`` bursts of 16 to 40 flushes, ``flush_queued``
   * - V5
     - With thresholds at 504 cells no queue ever reaches its threshold, so a CPU that stops reading fills the buffer and frames between idle ports are truncated.
     - high
     - The reset threshold is 96 cells per queue.
     - ``cpu_hold``, ``buffer_full``, ``reserve_full``
   * - V6
     - A station on a local port sending ring-control frames can use up the ring-control reserve.
     - medium
     - Only frames from ports 0 and 1 and from the ring engine may take reserved cells.
     - ``tb_cls``
   * - V7
     - The ring-control queue's threshold register accepts writes that have no effect.
     - low
     - The register is read-only.
     - ``regs``
   * - V8
     - The receive window after an RMII reset and the count of a frame cut before its first word reached the core differed from the specification's wording.
     - low
     - The specification now gives the design's figures, which follow from the reset synchronizer.
     - ``rmii_reset_each``

Review of the ring engine plan
------------------------------

The ring engine's part of the specification was reviewed before its RTL settled, by a reviewer who had only the requirements and the plan. Each finding came with a worked case and changed the specification as the fix column says.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A topology change marked closed waits at the head of a ring-control queue behind a 1522-byte frame, and the urgent test frames of the next rounds queue behind it without cutting anything. Both are lost, and an intact ring opens into a loop. A link-down report behind such a frame misses the 200 µs heal.
     - high
     - Urgent frames go ahead of other ring-control frames and cut the data frame as soon as they are queued. An urgent frame replaces a waiting frame that is not urgent.
     - ``tb_egress`` (urgent ahead of a waiting frame, replacement), ``ring_false_open``, ``ring_link_down_heal``
   * - E2
     - An urgent round ends at P/2. Four hops of a cut, a gap and a 64-byte store-and-forward take about 47 µs, so at P = 100 µs the margin is under 3 µs, and at P = 50 µs every urgent round is lost and an intact ring opens.
     - high
     - An urgent round ends at max(P/2, 60 µs), the next round waits for its end, and the specification says how to choose P for a longer ring.
     - ``tb_ring_engine``, ``ring_false_open``, ``ring_reserve``
   * - E3
     - Whether the engine's own test frame replaces a waiting one or waits for room was open. Waiting lets an urgent round be lost behind an old test frame.
     - high
     - The engine's test frame replaces a waiting test frame in each queue and waits only for a test frame being sent.
     - ``tb_egress``, ``ring_urgent_replace``
   * - E4
     - A broadcast already on the wire when the ring closes ends at a client after the released port forwards, and is flooded there a second time. A frame that starts while a returning manager port is Blocking is accepted when the port forwards before it ends.
     - high
     - A data frame is dropped when its reception overlaps a drop window, and as blocked when its port was not Forwarding at any moment of its reception.
     - ``tb_cls`` (window overlap, blocked during a frame), ``ring_duplicates``
   * - E5
     - A ring that stays closed for 3.3 to 6.5 s at P = 100 µs compares a new link-down report against a closing round 32,768 rounds old and ignores it as stale. A ring open that long cannot close.
     - high
     - No report is stale once 16,384 rounds have started since the closing, and a round's being after the opening is a flag, not a sequence comparison.
     - ``tb_ring_engine``
   * - E6
     - A manager disabled and enabled again restarts its sequences at zero, clients keep newer ones, and held ports are never released.
     - high
     - Test frames carry a restart flag until a round returns in both directions, and a client that sees it takes the manager's sequences.
     - ``tb_ring_engine``
   * - E7
     - Frames being sent still hold their cells, so two queues of two, two receptions, two frames being sent and one generated frame need 9 of the 8 reserved cells.
     - medium
     - A frame being sent keeps its place in the ring-control queue, so each queue holds at most two frames in all.
     - ``tb_egress``, ``ring_reserve``
   * - E8
     - Several outcomes were open: the first closed topology change at once or after S, a cut frame under 64 bytes, repeats of one report in one-way loss, a return and a report in one cycle, and the margin of the 130 µs spacing.
     - low
     - Each is stated in the specification, and the urgent spacing is 140 µs.
     - ``tb_ring_engine``, ``ring_one_way``

Ring engine changes after the top-level runs
--------------------------------------------

The cases below came from the ring engine's known issues after its first top-level runs, and K4 from working K3's fix through by hand. Each fix changed the specification before the RTL, and the tests in the last column were written from the specification afterwards.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - A client port stays held for more than 32,768 rounds on an open ring. Its noted test sequence is then more than half the sequence space behind, every release after a failed link-up round compares as older, and the port stays held until the ring closes.
     - medium
     - A held port counts the test rounds it sees, up to 16,384, and once the count is full any release frees it.
     - ``tb_ring_engine`` ``held_wrap``
   * - K2
     - An engine test frame reaches a ring-control queue in the few cycles in which a relayed test frame that it would replace is releasing the frame it replaced. The engine's frame is refused as a tail drop and its direction counts as lost for the round.
     - medium
     - Each place keeps two replaced frames until release, and only a third replacement before the first has gone is refused. The specification gives the outcome of an offer in every cycle of a release.
     - ``tb_egress`` release window, ``ring_urgent_replace``
   * - K3
     - In ``ring_lost_changes`` every copy of a closing change is lost on the way to the held ports, and the closed manager answers each repeat of their link-up reports with a new closing change. Five closing changes were seen where three do, and each extra one flushes the ring ports of every switch.
     - medium
     - A closed manager ignores a link-up report whose noted topology-change sequence is older than its own, and withdraws the urgent round that reports asked for when it decides a closing change.
     - ``ring_lost_changes`` (exactly R closing changes), ``tb_ring_engine`` ``link_up_answers``
   * - K4
     - With K3's fix alone, every copy of a closing change is lost at a held client, and the manager enters one-way loss before a test round passes. The client takes the new sequence from a test frame marked open, and the closed test frames that follow are no longer newer, while the manager ignores the port's reports. The port stays held.
     - high
     - A test frame marked closed releases every held port whose noted topology-change sequence is older than the frame's, whether or not it acts as a topology change.
     - ``tb_ring_engine`` ``closed_test_release``
   * - K5
     - A manager disabled and enabled again within 150 µs per switch restarts its sequences while its old test frames are still on the ring. An old frame reaches a client after a restart frame, acts as a newer topology change and releases a held port. Software was trusted to wait.
     - high
     - The engine holds an enabled manager until ``RegRingHold`` microseconds have passed since the disable or the core reset, with the hold shown in ``RegRingStatus`` bit 6.
     - ``tb_ring_engine`` ``restart_hold``, ``ring_restart_hold``

Ring-control place held for the generator
-----------------------------------------

The case below came from the top-level test ``ring_queued_copies``. Its fix was worked through against the specification's rules for the ring-control places before the RTL changed, and it had no separate review.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K6
     - A client's generator takes a link-up report while the place for other frames on port 0 is free, and a relayed link-up report reaches port 0's queue in the 30 to 45 cycles before the engine's frame does. The relayed frame takes the place, and the engine's copy is refused on port 0 as a tail drop although it counts as sent. Sending the refused copy again closed only part of the race and went on sending after a disable.
     - medium
     - The generator holds the place on each port of its frame from the take to the cycle after the enqueue, and the classifier marks the generator's frames. A held place refuses every other frame of its kind, except an urgent one over a held frame that is not urgent, and a waiting frame that a held urgent frame may replace is not started. A disable drops the hold at once.
     - ``tb_egress`` hold phase, formal ``ring_held_for_engine`` and ``ring_held_not_started``. ``ring_queued_copies`` (copies behind a relayed report) and ``ring_disable_hold`` (a disable during the hold).

Link continuity on the ring ports
---------------------------------

A ring link that stopped carrying frames while both PHY links stayed up was found by the manager only through lost test frames, and when it came back without a link event every ring port forwarded, so the ring was a loop until a later round returned. The fix adds a continuity check between the two ends of every ring link (see "Link continuity" in the interface specification), and the same change makes a client take its sequences from its first test frame after an enable. The plan of both was reviewed against the requirements and the specification alone, before and while the RTL was written, and the protocol model was run on it. The rows below are the faults that review and the model showed, each with its failing case.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The silence was counted from the end of the last frame received, so a frame of more than about 370 bytes made its port silent while it was still arriving. A 1522-byte broadcast into switch 2 port 0 Disabled the port 30 µs into the frame, the ring opened and the broadcast was dropped, and every long frame repeated it.
     - high
     - Every word received restarts the silence count, and every word handed to the MAC restarts the send count.
     - ``link_silence`` (a full-size frame keeps the port heard)
   * - L2
     - A client's first test frame after its enable belonged to the round that closed the ring, while its link-down reports for a flap before that frame were still repeating. The copies took that round's sequence, were not stale, and opened a ring whose held ports the closing change had just released, so the ring looped for about 130 µs.
     - high
     - Sequences taken from a first frame or a restart frame are noted by held ports, and taken by repeating reports, with the test sequence one less.
     - ``tb_ring_engine`` ``client_first_test``
   * - L3
     - After a manager restart with a break elsewhere, every round carried the restart flag and noted the held ports again with its own sequence. The release naming that round freed nothing, and the 16,384-round count restarted every round, so the ports stayed held while the break lasted.
     - high
     - As for L2, held ports note the test sequence one less from a restart frame.
     - ``tb_ring_engine`` ``client_first_test_held``
   * - L4
     - With a 20 µs send count, one frame lost whole on an idle link left a gap of about 44 µs, past the 30 µs silence, so one lost test frame opened the ring.
     - medium
     - The send count is 10 µs. One lost frame leaves about 19 µs, two about 31 µs and three always make the port silent.
     - ``link_frames``, ``link_silence``
   * - L5
     - An outage shorter than 30 µs is not seen at the link's ends. If it destroys both frames of an urgent round that follows a round lost for another reason, the manager opens a ring whose link is already back, and the ring loops until the next round returns, at most 140 µs plus U.
     - medium
     - Test-frame loss no longer opens the ring (N1 below).
     - see N1
   * - L6
     - Link-down reports that a client sends after its enable and before its first test frame carry sequence 0, which the manager can take as stale. With P = 1,000 µs every copy of a report was ignored, and the ring healed only by test-frame loss after about 2,400 µs.
     - medium
     - Such reports carry flag bit 3 and are current (N5 below).
     - see N5
   * - L7
     - A data frame cut by an urgent frame before 64 bytes is counted as a runt, so one FCS error followed by such a cut made a port silent.
     - low
     - Only FCS, alignment and RX_ER errors count in the error run. Runts, aborts, oversize frames and overflows count neither way.
     - ``link_errors``
   * - L8
     - A continuity frame cannot be cut, so an urgent frame behind one waits about 13.5 µs on that hop instead of 11 µs.
     - low
     - The specification gives the figure. Four hops still take under the 60 µs wait of an urgent round.
     - not measured
   * - L9
     - The outcome of a queued frame and a due continuity frame in one cycle, of a good frame ending in the cycle of the silence, and the restart of the counts at an enable, a link return and an RMII reset were not stated.
     - low
     - The specification states them. The queued frame goes first, the good frame wins, and every count starts from zero.
     - ``link_frames`` (first frame 9 to 12 µs after the enable), ``link_silence``
   * - L10
     - The client's ring state after a first frame with the restart flag was given two ways.
     - low
     - The first frame leaves the client's ring state as it was.
     - ``tb_ring_engine`` ``client_first_test``
   * - L11
     - A switch whose engine is disabled sends no continuity frames but may still forward data on ports 0 and 1, so its neighbours' ports flap between silent and held.
     - low
     - The specification asks software that disables a ring switch's engine to set its ports 0 and 1 Disabled.
     - documentation only
   * - L12
     - With the engine enabled, test frames take about 6.7% of a ring port at P = 100 µs, so a ring port offered 100% of 64-byte data is oversubscribed. This was not caused by the change.
     - low
     - None. Listed in the README's known issues.
     - not covered
   * - L13
     - Protocol model: a link stopped in one direction only, so only one end was silent. The other end kept Forwarding and queued a broadcast behind a backlog while the ring was open. After the repair the silent end was released by a closing change whose relay toward its neighbour it had dropped, because its own link-up report held the other place, so the neighbour never purged and the old copy arrived a second time.
     - high
     - A port that hears nothing flags its continuity frames, and a flagged frame makes the receiving port silent too, so a one-way stop fails both ends.
     - ``link_flagged``, ``ring_silent_one_way``
   * - L14
     - A data frame whose first word waited for the MAC while a continuity frame was handed over could not be cut, so an urgent frame that arrived then went out behind the continuity frame and a 4-byte cut frame, about 15.7 µs on that hop. Four such hops take about 62.9 µs, past the 60 µs wait of an urgent round.
     - medium
     - The egress withdraws such a frame whole, with no abort, when no word of it has gone, so only the continuity frame is ahead of the urgent frame.
     - ``link_urgent_wait``
   * - L15
     - A frame taken from the queue whose first word waited for the MAC's FIFO when an RMII reset began was sent whole after the reset ended, so a data frame could leave a client ring port that had just come back held.
     - medium
     - The MAC takes and drops every frame offered while its RMII side is in reset, as the reset table states.
     - ``link_reset_taken``
   * - L16
     - A port that heard again sent its first unflagged continuity frame only after 10 µs without a frame, so a neighbour it had flagged stayed silent for as long as steady load left no such gap.
     - low
     - A port that hears again sends an unflagged continuity frame at once, after the frame being handed over.
     - ``link_unflag_busy``
   * - L17
     - A port flagged silent by its neighbour never recovered once that neighbour's engine stopped, and the specification said both that it came back with the next frame and that only an unflagged continuity frame clears it.
     - low
     - The specification states that such a port stays silent until the neighbour's engine runs again. Software disables ports 0 and 1 with the engine (L11).
     - documentation only
   * - L18
     - The specification did not say that runts, oversize frames and overflows stay out of the error run, nor that a manager's silence watch starts at the end of its restart hold.
     - low
     - The specification states both as the design does them.
     - ``link_errors``; the hold case is documentation only

Opening only at a Disabled port
-------------------------------

Two cases remained after the continuity change (L5 and L6 above). An outage shorter than the silence check could still cost the manager its threshold of test frames and open a ring whose links all carried frames again, and a client enabled on a running ring wrote link-down reports that the manager took as stale. The manager now opens only at a ring port known to be Disabled, test-frame loss leads to the loss state and its locate rounds, and a client's reports before its first test frame carry a flag that makes them current (see "Opening and closing" and "Clients" in the interface specification). The rules were written into the specification first and checked in the protocol model, which found N4, N6 and N7 and the two open cases at the end. Each row was then shown by a directed test on the RTL before and after its fix.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - With P = 100 µs and N = 3, a bit error on one test frame and one on each frame of the next urgent round, all on working links, opened the ring 60 µs after that round started. Every ring port forwarded, and a station on switch 0 received the broadcast of a station on switch 2 twice. Any number of outages shorter than 30 µs did the same.
     - high
     - Test-frame loss never opens the ring. It leads to the loss state, in which the secondary stays Blocking until a link-down report that is not stale or one of the manager's own ports shows a Disabled port. A round back both ways with both manager ports up ends the state without a change.
     - ``ring_urgent_bit_errors``, ``ring_short_outages``, ``tb_ring_engine`` ``loss_both_ways``, ``loss_one_way`` and the ring of four with short and random outages
   * - N2
     - The release after a failed link-up round on an open ring, and the clearing of a manager port's returned mark after a failed urgent round, took the loss of both frames as a break elsewhere. An outage that was already over freed the last blocked port and closed a loop.
     - high
     - Both need an indication: one of the manager's own ring ports Disabled at the round's end, or a current link-down report written after the round's frame passed its sender.
     - ``ring_outage_link_up``, ``ring_outage_return``, ``tb_ring_engine`` ``release_needs_indication``, ``manager_own_port``, ``link_up_opening_release``
   * - N3
     - Without the opening on loss, a link whose reports were lost or taken as stale, or a link down at a manager's enable, would never open the ring.
     - medium
     - Urgent rounds of a closed manager, every round of the loss state and the urgent rounds that a link-up report or a return asks for carry the locate flag, and a client with a Disabled port answers with link-down reports that carry the round's sequences. In the restart period a report counts when its sequence lies between the first locate round and the current one.
     - ``tb_ring_engine`` ``locate_finds_link``, ``client_locate``, ``restart_range``, ``manager_cut``, ``link_flagged``, ``ring_interval_max``
   * - N4
     - Protocol model: a locate frame that arrived on the Disabled (silent) port itself was answered. The frame ended the silence, the round passed the port and closed the ring, and the answer, which carried that round's sequence, then opened the closed ring with every port forwarding.
     - high
     - A client answers a locate frame only when it arrives on its up port. The relay of that frame toward the Disabled port is discarded, so its round cannot close the ring.
     - ``tb_ring_engine`` ``client_locate``, ``link_flagged``
   * - N5
     - L6: with P = 1,000 µs and switches 2 and 3 restarted, every link-down report for the link between them carried sequence 0 and was stale, and the ring opened only on test-frame loss after about 2,300 µs.
     - medium
     - Reports written before the client's first test frame carry flag bit 3 and are current. The generator takes such a copy only while its port is Disabled and no frame arrives on it, so it reaches the manager ahead of any round that crosses the failed link later. The manager takes no flagged report as an indication for a release.
     - ``ring_restarted_ends``, ``tb_ring_engine`` ``flagged_report_manager``, ``flagged_report_client``, ``flagged_report_gate``, ``link_silence``
   * - N6
     - Protocol model: a port that came back held after a client's enable noted sequence 0, and a repeat of an old change marked closed compared newer and freed it while the ring was open at that link.
     - high
     - Before its first test frame a client releases no held port and stops no reports on a change.
     - ``tb_ring_engine`` ``change_before_first_test``
   * - N7
     - Protocol model: in one-way loss the manager's port 0 went down, a round already in flight came back both ways, and the ring closed with port 0 Disabled and the secondary Blocking, which cut the manager off.
     - medium
     - A round back both ways ends the loss state only while both manager ring ports are up.
     - ``tb_ring_engine`` ``loss_return_port_down``
   * - N8
     - Protocol model, open: two clients at the ends of a held link whose engines are disabled and enabled again while the ring is open forget the hold, and the ring is a loop until a later round closes it.
     - medium
     - None in this change. Listed in the README's known issues.
     - not covered
   * - N9
     - Protocol model, open: a client enabled again after it lost every copy of a topology change takes its sequences from its next test frame without a flush, so a stale forwarding entry toward the old path stays until it ages out.
     - low
     - Closed by R5 below: a client flushes whenever a test frame moves its topology-change sequence, the first one after its enable included.
     - ``tb_ring_engine`` ``client_first_test``, ``restart_moves_sequence``

Frames that went all the way round
----------------------------------

Three cases still let a station receive a frame twice after the opening rule above. A link-down report could open the ring after its port had come back and been released, a data frame sent through the secondary while the ring was open could keep ahead of the non-urgent closing change and come back to its source, and a data frame queued at a neighbour whose first copy of an opening change was lost could come back through the secondary. The rules were changed in the specification first (the closing round in "Opening and closing" and "Clients", the neighbour's shown sequence and the window wait in "Drop windows"), modelled in the protocol model, and each case was then written as a four-switch test that fails on the RTL before the change.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With P = 100 µs, N = 3, R = 3 and S = 124 µs, a one-way outage made switch 3's port 1 silent after round 20 had passed it, and the port came back held. Round 20 returned both ways through the held port and closed the ring, the closing change released the port, and the port's first link-down report (sequence 20) then reached the manager, was not stale and opened the ring with every port forwarding.
     - high
     - Test frames and topology changes carry the closing round in bytes 22 and 23. A held port is released by a frame marked closed only when its closing round is newer than the port's noted test sequence, which every report of its failure carries at most, so a report of a released port is always stale. A closed manager answers a link-up report whose noted test sequence is not older than the closing round, so a port that a closing leaves held asks for another.
     - ``ring_release_late_report``, ``ring_release_random``, ``tb_ring_engine`` ``closed_change_release``, ``closed_test_release``, ``link_up_answers``, ``late_report_after_return``
   * - R2
     - As R1, but the report that opened was the second copy of a report whose first copy reached the open manager, sent S later, after the closing change of a round that had passed both ends before they fell silent.
     - high
     - As R1.
     - ``ring_release_report_repeat``
   * - R3
     - As R1, but the closing change had been decided before the port failed, and it reached the end of the link 0.1 µs after the port came back, ahead of the port's report.
     - high
     - As R1. The closing round of that change is the round the port had already seen, so the port stays held.
     - ``ring_release_early_change``
   * - R4
     - Under bursts of full-size frames, a broadcast sent through the open secondary stayed ahead of the secondary's closing change, which is not urgent, reached the far end of the repaired link after the change from the primary's side had released it, and entered the manager's primary after the primary's window had closed. The station that sent it received it back.
     - high
     - Every switch shows its topology-change sequence in its continuity frames, sends one after every flush behind every frame taken before it, and moves the sequence only with a flush. A window opened for a change waits until the port's neighbour has shown that change, so a frame looked up before the change is dropped at the first switch that took the change before the frame arrived.
     - ``ring_purge_closing``, ``tb_ring_engine`` ``manager_window_wait``, ``echo_after_flush``, ``neighbour_shown``
   * - R5
     - A first copy of an opening change lost to a bit error let a frame that the neighbour had queued before the change reach the secondary after its window had closed, and come back to its source. The specification accepted it and the scoreboard let that one copy through.
     - high
     - As R4. A port whose neighbour has not taken the change keeps its window open until a repeat or a test frame reaches the neighbour. The scoreboard's allowance is gone. Found while working R4: a switch whose sequence moved without a flush (a client's first test frame, a restart frame) would show a change it had not acted on, so such a frame now flushes and opens the window of its relay port.
     - ``ring_purge_lost_opening``, ``tb_ring_engine`` ``restart_moves_sequence``, ``client_first_test``
   * - R6
     - Found while working R4: a client's released port, and a manager's returned port that starts to forward at a closing, forwarded the neighbour's frames at once, also where the neighbour had not taken the change.
     - medium
     - A port that starts to forward after a return opens its window and waits for the neighbour to show the switch's current sequence, also when a manager port's returned mark is set and cleared in one cycle.
     - ``tb_ring_engine`` ``release_waits``, ``return_waits``, ``return_waits_other``
   * - R7
     - Found while working R4: the continuity frame that follows a flush could leave ahead of a data frame that the egress had taken before the flush but whose first word was still being read, and it went ahead of an urgent frame relayed at the moment of the flush, which then waited 17 to 19 µs on that hop.
     - medium
     - The egress shows a frame taken but not yet offered, and the continuity frame waits for it. An urgent frame goes ahead of a waiting continuity frame, so it still waits behind at most one continuity frame per hop.
     - ``link_urgent_wait``, ``ring_abort_resend``, the link unit's assertions
   * - R8
     - Found while working R4: after a manager's restart a neighbour could still show a larger sequence from before it and end the restarted manager's window wait early, and a restart frame, which carries closing round 0, could release a held port whose note lay in the upper half of the sequence space.
     - low
     - A wait ends only when the neighbour's last shown sequence lies between the change and the switch's own sequence. A restart frame releases no port.
     - ``tb_ring_engine`` ``neighbour_shown``, ``restart_releases_nothing``
   * - R9
     - Found by the protocol model while working R1: after a manager's restart, round r passed a client in one direction, the client's other ring port failed and came back held with note r, and the other frame of round r, which carries the restart flag, noted the port again with r - 1. Round r then closed the ring at the end of the restart, its closing round released the port, and a report of the failure carrying r opened the ring with every port forwarding.
     - high
     - A restart frame whose test sequence the client has already taken from the other frame of its round notes a held port with that sequence, not one less, so the closing by that round leaves the port held.
     - ``ring_restart_note``, ``tb_ring_engine`` ``restart_same_round_note``, ``restart_newer_round_note``, the protocol model's restart sizes and ``FaultRestartNoteLess``, ``client_restart_note`` (``make formal``)
   * - R10
     - Found by ``ring_release_late_report`` on seed 1: a data frame ended on the manager's primary two cycles before a link-down report ended on its secondary. The classifier passed the report to the engine at once while the data frame still waited for its lookup, so the frame was decided after the opening, went out of the secondary and reached a station twice, and its source was learned with the epoch after the flush.
     - high
     - A frame goes only to ports that forwarded both at its take and at its decision. The engine hears of a ring-control frame only after every frame taken before it has been decided, and no frame is taken until the flush, windows and port states that the engine sets on it are seen.
     - ``ring_release_late_report``, the classifier's assertions ``LookupOnlyToForwarding`` and ``RingNoticeInOrder``
