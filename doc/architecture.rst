Lepel-RSW architecture
======================

Lepel-RSW is a store-and-forward switch built around one shared cell buffer and one forwarding database. Every frame, whichever port it comes from, is written into 128-byte cells as it arrives, classified and looked up once it has ended, and then read back out by each destination port. This page explains how the units fit together and why the numbers work. The pin-level behaviour is in the interface specification.

Data path
---------

.. code-block:: text

     RMII 0..3                                                         RMII 0..3
   -----------> lrs_mac (rx) --+                              +--> lrs_mac (tx) ----------->
                               |                              |
   s_axis ----> lrs_cpu_tx ----+--> lrs_ingress x5 --+        +--< lrs_egress x5 ---> m_axis
                               |        |   |        |        |        |   |
                               v        |   v        v        |        |   v
                        lrs_classifier  |  lrs_buf (16384 x 32, 11-way arbiter)
                          |      |      |                              |
                          v      +------+--> lrs_qm (free list, chains, reference counts)
                        lrs_fdb        enqueue ----------------------> lrs_egress queues

A MAC receives a frame in its RMII domain, checks it and passes 32-bit words with an end status (error flags, length, SFD timestamp) through an asynchronous FIFO into the core. The CPU transmit adapter turns ``s_axis`` beats into the same word stream. Each of these five sources has its own ingress writer. The writer holds the first four words until the parser for that source has seen the destination address and EtherType, because the class of the frame (ring control or data) decides whether the first cell may come from the ring-control reserve. From then on it writes words into cells as they arrive and links each new cell to the previous one.

At the end of the frame the writer hands a frame record (head and tail cell, length, status) to the classifier. The classifier serves the sources round robin and sends one lookup-with-learn request per data frame to the FDB, so the decision sees the table as it is after any flush that came before the frame ended. Several requests can be in flight, and responses come back in order. The decision gives a destination mask and a queue. Each egress unit says whether the frame fits under its queue's threshold, the queue manager writes a reference count equal to the number of destinations that accepted, and each accepting egress unit appends the frame to its queue. A frame with no destination left has its chain returned to the free list at once.

Each egress unit picks its next frame by strict priority, walks the cell chain and reads the words back through the buffer arbiter into the MAC transmit FIFO, or for port 4 into the CPU receive ring, which has a memory of its own so that a slow CPU never holds the shared buffer. When the last destination has finished with a frame, its whole chain goes back onto the free list in one write.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Job
   * - ``lrs_mac`` (x4)
     - ``rtl/mac``
     - RMII receive and transmit, FCS, frame checks, timestamps, asynchronous FIFOs, MAC counters
   * - ``lrs_cpu_tx``
     - ``rtl/cls``
     - ``s_axis`` into a source stream, length and keep checks
   * - ``lrs_ingress`` (x5)
     - ``rtl/buf``
     - Header hold, cell writing, chain links, truncation
   * - ``lrs_classifier``
     - ``rtl/cls``
     - Parser per source, ring-control recognition, multicast hash, forwarding decision
   * - ``lrs_fdb``
     - ``rtl/fdb``
     - 2,048-entry table, lookup, learning, software commands, epochs and flush, scrub
   * - ``lrs_qm``
     - ``rtl/buf``
     - Free list with prefetch, next-cell RAM, descriptors, reference counts, release
   * - ``lrs_buf``
     - ``rtl/buf``
     - Cell data RAM behind the 11-way registered round-robin arbiter
   * - ``lrs_egress`` (x5)
     - ``rtl/egress``
     - Queue lists, tail drop, strict-priority scheduler, discard, reader
   * - ``lrs_cpu_rx``
     - ``rtl/cpu``
     - CPU receive ring of 64 pages of 256 bytes and its stream on ``m_axis``
   * - ``lrs_regs``
     - ``rtl/regs``
     - APB4 register file: decode and configuration, with the switch counters and interrupts (``lrs_regs_cnt``), database commands (``lrs_regs_fdb``) and the ring engine bank (``lrs_regs_ring``)
   * - ``lrs_timebase``
     - ``rtl/common``
     - 32-bit core-cycle count, 1 µs tick, Gray copy for the RMII domains
   * - ``lrs_ring``
     - ``rtl/ring``
     - Ring engine: manager (``lrs_ring_mgr``, with its receive stage, round timing and round-trip statistics) and client (``lrs_ring_client``), port states of ports 0 and 1, flush requests
   * - ``lrs_ring_tx``
     - ``rtl/ring``
     - Frame generator, source 5, one ring-control frame in flight
   * - ``lrs_ring_window``
     - ``rtl/ring``
     - Drop window of each ring port
   * - ``lrs_ring_link`` (x2)
     - ``rtl/ring``
     - Link continuity of each ring port: continuity frames into the MAC, silence and error watch

Ring engine
-----------

The engine is one unit with two roles, and the role bit holds the unused one in reset. It never touches frames itself. It sees every good ring-control frame of ports 0 and 1 as a set of fields from the classifier, once the frame has ended, with the receive SFD time. It asks the generator for frames as requests (type, flags, sequences, ports, urgency), and the generator writes each one into the buffer through its own ingress writer as source 5, so the engine's frames take the same path as any received frame and draw on the ring-control reserve. Test frames carry the timestamp flag, so each transmitting MAC writes its own SFD time into them, and one stored frame serves both ring ports.

The engine drives the state of ports 0 and 1 through the register file, which still forces Disabled while a link is down. Its flushes are merged with software flushes at the FDB, and every flush steps the epochs of ports 0 and 1, which also purges their queued data at dequeue. The drop windows are kept beside the engine because they need only its open pulses, the egress units' report of topology changes still waiting in a ring-control queue, the engine's wait per port and the time base. The engine keeps, per ring port, the topology-change sequence that the neighbour showed last in a continuity frame, a topology change or a test frame, and holds a port's window until that sequence lies between the change the window was opened for and the switch's own. The bound by our own sequence matters after a manager's restart, when a neighbour can still show a sequence from before it that compares newer than the restarted ones. This is what stops a data frame that was looked up before a change from going all the way round when a copy of the change is lost or arrives behind it, and it costs a window of up to one full-size frame time at each end after a change instead of W alone.

The classifier relays ring-control frames on a client and marks the urgent ones, so a relay never waits for the engine. Urgency is carried in the queue entry. An egress unit that gets an urgent frame while it is sending a data frame cuts the data frame short with an abort word, sends the urgent frame, and sends the data frame again from its head cell afterwards if its port is still forwarding and has not been flushed. The ring-control queue is kept in flops, because it has only two places and replacing a waiting test frame must be cheap.

Timers count the 1 µs tick. Every comparison of 16-bit sequences is serial. The manager never compares sequences that can be more than 16,384 rounds apart, and a client stops comparing a held port's noted test sequence once the port has seen 16,384 rounds, by a saturating count per port. A client takes the sequences of its first test frame after the enable without comparing them, because its own are still those of the reset and can compare either way with those of a manager that has been running for a while.

The restart hold sits in ``lrs_ring`` in front of the two roles. A 16-bit count of microsecond ticks restarts at a core reset and at every falling edge of the enable, and the manager role gets its enable only once the count has reached ``RegRingHold``. A flag remembers that the engine has started, so raising the hold while the engine runs stops nothing. While the manager waits, ``lrs_ring`` shows the disabled status with the hold bit and blocks both ring ports itself, because the register file already follows the engine's port states from the enable on.

Each ring port has an ``lrs_ring_link`` between its egress unit and its MAC. It counts the microseconds since a word was last handed to the MAC and, after 10 of them, hands over a 15-word continuity frame of its own between two queued frames, so the frame never touches the buffer or the queues and a queued frame simply waits behind it. The same unit watches the words of its port where they reach the ingress writer. While the engine runs, the port hears nothing after 30 µs without a word, or after two frames in a row with an FCS, alignment or RX_ER error. Any word counts, not only a frame end, because a full-size frame takes 121 µs to arrive. A port that hears nothing sets flag bit 0 of its continuity frames, and the unit picks the group address, EtherType, type and flag out of the first four words of each received frame, so a flagged continuity frame from the neighbour makes the port silent as well until an unflagged one arrives. That way a link that stops in one direction fails at both ends. The silent bit is ANDed out of the engine's link input and forces Disabled in the register file, so the engine, the egress units and the generator treat a silent port exactly as a port whose link has dropped. For example, a client whose port 1 hears nothing for 30 µs flushes and sends link-down reports on port 0, and when a good frame arrives on port 1 again the port comes back held, as after a link-up. Each continuity frame carries the engine's topology-change sequence in bytes 16 and 17, and the unit hands the sequence of every good continuity frame it receives to the engine. The engine asks each unit for a continuity frame at once after every flush, at the earliest in the cycle in which the flush reaches the egress dequeue check, so the frame follows every data frame that was taken before the flush. The classifier drops continuity frames at the decision, so they are neither relayed nor given to the engine's frame input. The unit also tells the engine while a frame is arriving on its port, from the first word until the classifier takes the frame's record, and in the cycle in which the port's link returns. A client uses it to take a link-down report that it wrote before its first test frame only while no frame is arriving on the failed port.

Each ring-control place keeps its replaced frames in a two-entry queue of head cells until the port's release register takes them, so a replacement is refused only when two replaced frames of one place still wait. The two places share one copy of that logic, indexed by place.

The generator checks the ring-control places when it takes a frame, but the frame needs 30 to 45 cycles through the buffer and the classifier before it is offered to the queues. We close that gap with a hold rather than a second try. The generator raises a hold with the frame's urgency on each port of the frame from its take until the classifier reports the decision, and the classifier marks the generator's own frame at its enqueue. A held egress unit gives the place of other frames only to that frame, or to an urgent relayed frame when the held one is not urgent, and it keeps a waiting frame that the held urgent frame may replace from being started. The hold is gated by the engine's enable, so a disable drops it at once. The manager answers a link-up report only while its noted test sequence is not older than the closing round, which needs no table of reports because the closing round's change and test frames release every port whose note is older. Test frames and topology changes carry the closing round in bytes 22 and 23 for this reason.

Memories
--------

Every RAM sits behind ``lrs_ram_sp``. In simulation it is a behavioural array. For synthesis, an array over 4,096 bits becomes an IHP SG13G2 single-port SRAM macro with ``A_DLY`` tied high, and smaller arrays stay in flops. The macros need 6.4 to 9.4 ns from clock to data at the slow corner against a 15.6 ns period, so the wrapper registers read data before any logic sees it, giving two cycles of read latency.

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Macro
   * - Cell data
     - 16384 x 32
     - 2 x 8192 x 32
   * - FDB ways
     - 4 x 512 x 64
     - 4 x 512 x 64
   * - Next-cell links
     - 512 x 9
     - 512 x 16
   * - Queue links, per port
     - 512 x 32
     - 512 x 32
   * - CPU receive ring
     - 4096 x 32
     - 2 x 4096 x 16

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Figure
   * - Buffer bandwidth
     - 32 bits at 64 MHz is 2.05 Gbps, against 800 Mbps for four ports in and out plus CPU traffic
   * - Service per buffer requester
     - at least one access in 11 cycles, where a MAC needs one word in 20.5 cycles
   * - 64-byte frames at line rate
     - 148,810 frames/s per port, one every 430 core cycles per port
   * - FDB requests
     - under one million per second against 64 million pipeline slots, two set reads each at most
   * - Ring-control cells
     - two receptions, two queues of two (a frame being sent keeps its place) and one generated frame need 7 of the 8 reserved cells. A replaced frame keeps its cell for the few cycles until its release, and at most one replacement per place is expected within that time
   * - Urgent frame per hop
     - the MAC transmit FIFO, a complemented FCS and the gap after a cut data frame, at most one ring-control or continuity frame already being sent, 6.7 µs store-and-forward of 64 bytes and the switch's latency, about 11 µs (13.5 µs behind a continuity frame)
   * - Cable cut
     - found by its two ends within about 30 µs, whose link-down reports open the ring. When every report is lost, P = 100 µs: one lost normal round, then the urgent round's locate flag brings reports from the ends, so about 200 µs plus their trip after the cut, then unblock and flush in the same cycle
   * - Link-down report
     - about 11 µs per hop for the report and the topology change marked open, so a four-switch ring heals in well under 100 µs

Clock domains
-------------

The core runs at 64 MHz. Each RMII port has its own 50 MHz reference clock, which may be up to 100 ppm away from its neighbours. The only crossings are the MAC FIFOs, the Gray-coded time base, the link inputs and the reset indications, each through ``lrs_sync`` or ``lrs_afifo``. A Gray sample is always within one count of the true time, so the difference of two timestamps is within two core cycles.
