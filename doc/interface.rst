Lepel-RSW interface specification
=================================

Lepel-RSW is a store-and-forward switch with four 100 Mbps RMII ports, one AXI4-Stream port to the vehicle CPU and an APB4 register interface. Ports 0 and 1 close the vehicle ring, ports 2 and 3 feed local devices, and port 4 is the CPU port. This page defines what is seen at the pins and in the registers. Everything a testbench needs to predict the block's output is given here, and where two requests can meet on one resource the outcome is stated.

Ports
-----

All single-bit control signals are active high unless the name ends in ``_n``/``_ni``. Arrays are indexed by port number.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk_i``
     - in
     - 1
     - 
     - Core clock, 64 MHz
   * - ``rst_ni``
     - in
     - 1
     - async
     - Core reset, asserted low asynchronously, released through a synchronizer
   * - ``rmii_ref_clk_i``
     - in
     - 4
     - 
     - RMII reference clock per port, 50 MHz, up to ±100 ppm from any other clock
   * - ``rmii_rst_ni``
     - in
     - 4
     - async
     - Reset of one port's RMII domain
   * - ``rmii_crs_dv_i``
     - in
     - 4
     - ref clock n
     - Carrier sense and receive data valid
   * - ``rmii_rxd_i``
     - in
     - 4 x 2
     - ref clock n
     - Receive dibit
   * - ``rmii_rx_er_i``
     - in
     - 4
     - ref clock n
     - Receive error
   * - ``rmii_tx_en_o``
     - out
     - 4
     - ref clock n
     - Transmit enable
   * - ``rmii_txd_o``
     - out
     - 4 x 2
     - ref clock n
     - Transmit dibit
   * - ``phy_link_i``
     - in
     - 4
     - async
     - PHY link status, high while the link is up
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - ``clk_i``
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - ``clk_i``
     - APB4 byte address, bits [1:0] ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - ``clk_i``
     - APB4 write data, byte strobes, protection (ignored)
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - ``clk_i``
     - APB4 read data, ready, error
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - 1 each
     - ``clk_i``
     - CPU transmit stream handshake
   * - ``s_axis_tdata_i``, ``s_axis_tkeep_i``, ``s_axis_tlast_i``
     - in
     - 32, 4, 1
     - ``clk_i``
     - CPU transmit data, byte keep, end of frame
   * - ``s_axis_tuser_i``
     - in
     - 8
     - ``clk_i``
     - Bit 0 directed, bits [5:1] port mask, bits [7:6] queue
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1 each
     - ``clk_i``
     - CPU receive stream handshake
   * - ``m_axis_tdata_o``, ``m_axis_tkeep_o``, ``m_axis_tlast_o``
     - out
     - 32, 4, 1
     - ``clk_i``
     - CPU receive data, byte keep, end of frame
   * - ``irq_o``
     - out
     - 1
     - ``clk_i``
     - Interrupt, level

Byte order is the same on every 32-bit path: the first byte on the wire is in bits [7:0]. MAC addresses in registers are written with the first byte on the wire as the most significant byte (address 01:23:45:67:89:AB is 48'h0123_4567_89AB, of which ``RegStationHi`` holds 16'h0123 and ``RegStationLo`` 32'h4567_89AB).

Clocks and resets
-----------------

The core domain (``clk_i``, ``rst_ni``) holds everything except the RMII halves of the four MACs. Each RMII domain (``rmii_ref_clk_i[n]``, ``rmii_rst_ni[n]``) holds that port's receive and transmit bit engines. Each reset is asserted asynchronously and released synchronously in its own domain. The two sides of every MAC FIFO follow one rule: a reset of either side empties the FIFO, and the other side is held in reset from when it sees that reset until the reset has been released and synchronized back.

While the logic behind a port is in reset, that port accepts no transfer. ``pready_o``, ``s_axis_tready_o`` and ``m_axis_tvalid_o`` are low while the core is in reset, and RMII receive data is dropped while either the RMII domain or the core is in reset.

.. list-table::
   :header-rows: 1

   * - Reset alone
     - What happens
   * - ``rmii_rst_ni[n]``
     - Port n goes to the Disabled state as if its link had failed. ``rmii_tx_en_o[n]`` is low. A frame of which at least one word had reached the core is ended there with the aborted status, so its cells are freed and it is counted as aborted. A frame cut before its first word reached the core leaves no trace and is not counted. A frame that was being sent is cut at the pins and the rest of it is dropped without a count, and so is a frame already taken from the queue that has not reached the pins. Frames queued for the port are discarded at dequeue. After the release the receiver waits for ``rmii_crs_dv_i`` to go low before it looks for the next frame. The other ports keep running.
   * - ``rst_ni``
     - All core state returns to its reset value: registers, counters, FDB (all entries invalid), queues and free list (all 512 cells free). The RMII halves are held idle: ``rmii_tx_en_o`` is low, and the receiver discards until the first frame whose carrier starts after the core is out of reset. A frame in transmission when the core reset arrives is ended at once with the complemented FCS, so the link partner drops it as aborted. A port can still start a frame on either of the first two rising edges of its reference clock after ``rst_ni`` falls (one started 20 ns after the fall, for example), because the transmit engine learns of the core reset through a two-stage synchronizer. Such a frame is ended right after its SFD with the complemented FCS.

After any reset ends, the first APB access is served normally, and the first ``s_axis`` beat is accepted once ``s_axis_tready_o`` is high. After an RMII reset the receiver waits until ``rmii_crs_dv_i`` has been low on two consecutive reference clocks (the end of a carrier) before it looks for a frame, so a frame whose carrier is first sampled high at one of the first four rising reference clock edges after ``rmii_rst_ni`` rises is dropped without being counted, while a frame whose carrier is first sampled high at the fifth edge or later is received. The reset synchronizer takes two of those edges and the wait for a low carrier the other two. After a core reset the receiver takes the first frame whose carrier starts after the core is out of reset.

RMII
----

Every RMII signal is sampled and driven on the rising edge of the port's reference clock. Bit 0 of a dibit is the earlier bit on the wire and bytes go least significant bit first. A received frame begins at the SFD (dibits 01, 01, 01, 11) after preamble dibits 01. After SFD the receiver tracks the nibble phase. Following the RMII rule for loss of carrier, ``rmii_crs_dv_i`` may be low on the first dibit and high on the second dibit of each remaining nibble, so the frame ends only when ``rmii_crs_dv_i`` is low on the second dibit of a nibble. ``rmii_rx_er_i`` high on any dibit from the SFD to the end of a frame marks the frame. RX_ER during the preamble is ignored.

The transmitter sends 7 bytes 0x55, the SFD 0xD5, the frame, zero padding up to 60 bytes, and the FCS, then keeps ``rmii_tx_en_o`` low for at least 96 bit times (48 reference clocks).

Received frame checks
---------------------

Frame length below counts from the destination address through the FCS. A good frame has a correct FCS, no RX_ER, 64 to 1518 bytes, or up to 1522 bytes when bytes 12 and 13 are 0x8100. The MAC strips the FCS. Every bad frame is dropped and counted in exactly one error counter, chosen by this precedence:

.. list-table::
   :header-rows: 1

   * - Order
     - Class
     - Condition
   * - 1
     - FIFO overflow
     - The receive FIFO toward the core was full while data arrived
   * - 2
     - RX_ER
     - ``rmii_rx_er_i`` was high during the frame
   * - 3
     - Runt
     - Fewer than 64 bytes
   * - 4
     - Oversize
     - More than 1518 bytes, or more than 1522 when tagged
   * - 5
     - Aborted
     - The received FCS is the complement of the correct FCS (a sender's abort), or the port's RMII domain was reset while the frame was being received
   * - 6
     - Alignment
     - A whole nibble or more after the last whole byte, and a bad FCS
   * - 7
     - FCS
     - Bad FCS otherwise

A frame dropped at its SFD because the receive FIFO has no room is counted as FIFO overflow even when an RMII reset follows at once. If the RMII reset lands on the very reference clock edge of the drop, the drop may or may not be counted. A core reset clears the count with every other counter.

Bits after the last whole byte are discarded, so a frame with trailing bits and a correct FCS is good. An RMII PHY delivers whole nibbles, so a lone dibit at the end of a frame is taken as noise: it is discarded and does not make an alignment error.

Timestamps
----------

The core keeps a free-running 32-bit count of core cycles (the time base). Each MAC captures it at the SFD of every received and every transmitted frame. A capture stands for the moment the last SFD dibit is sampled at (receive) or driven onto (transmit) the RMII pins, so the MAC subtracts its own synchronizer delay. Each capture is within one count of that moment, so the difference of two captures is within two core cycles.

A frame handed to a MAC with its timestamp flag set has bytes 24 to 27 replaced by the transmit timestamp, most significant byte first, before the FCS is computed. The ring engine's test frames use this.

Forwarding
----------

Port states
~~~~~~~~~~~

Each port is Disabled, Blocking or Forwarding. Ports 0 to 3 are Disabled while ``phy_link_i`` is low or the port's RMII domain is in reset, and ports 0 and 1 also while the ring engine finds them silent (see Link continuity). Otherwise a port takes the state written in ``RegPortState`` (or, for ports 0 and 1 with the ring engine enabled, the state the ring engine sets). Blocking passes ring-control frames only, in both directions.

Data frames
~~~~~~~~~~~

A frame is classified when its first 16 bytes have arrived and forwarded when it has ended. A data frame received on a port that is not Forwarding is dropped and counted in that port's blocked counter. It is not learned. A good data frame received on ring port 0 or 1 inside that port's drop window (see Ring engine) is dropped without learning and counted in ``RegRingCnt`` 14. A bad frame counts only as an error and a frame on a port that is not Forwarding only as blocked. For any other good data frame the source address is learned on the receiving port (unless it is a group address), and the destination mask is built from the lookup of the destination address.

.. list-table::
   :header-rows: 1

   * - Destination address
     - Ports 0 to 3
     - CPU port 4
   * - Unicast, equal to the station address
     - none
     - yes
   * - Unicast, table hit on port p in 0..3, p not the source
     - p, if p is Forwarding
     - promiscuous
   * - Unicast, table hit on the source port
     - none (filtered)
     - promiscuous
   * - Unicast, table hit on port 4
     - none
     - yes
   * - Unicast, miss
     - every Forwarding port but the source
     - promiscuous
   * - Broadcast
     - every Forwarding port but the source
     - if ``CtrlCpuBcast``, or promiscuous
   * - Multicast
     - every Forwarding port but the source
     - if its hash bin is set, or promiscuous

The CPU port is included only when it is Forwarding and the frame did not come from it. Promiscuous means ``CtrlCpuPromisc`` is set. A group destination address is flooded whatever the table holds, and a group address equal to the station address also goes to the CPU. A data frame from the CPU, directed or not, is dropped and counted as blocked while port 4 is not Forwarding.

The multicast hash bin is the six most significant bits of the CRC-32 register after the six destination address bytes have been shifted in, in wire order, into a register preset to all ones, most significant bit first, without final inversion. This is the legacy adapter's rule (the register description "Internal adapter registers", paragraph on the multicast address registers MAR0 to MAR7). In Python, ``bin = int(f"{~zlib.crc32(da) & 0xFFFFFFFF:032b}"[::-1], 2) >> 26``. Bin k is bit k of ``RegMcastLo`` for k below 32 and bit k-32 of ``RegMcastHi``. Example: 01:00:5E:00:00:01 falls in bin 31.

The queue is ``RegPcpMap`` bits [2p+1:2p] for a tagged frame with PCP p, and the receiving port's field of ``RegDefaultPrio`` for an untagged frame. Tags are carried unchanged.

A CPU frame with the directed bit of ``s_axis_tuser_i`` set is not looked up or learned. It goes to the ports in its mask (bit 4 ignored) and the queue in its queue field.

Ring-control frames
~~~~~~~~~~~~~~~~~~~

A ring-control frame is an untagged frame whose destination address equals ``RegRingGroupLo``/``Hi`` and whose EtherType equals ``RegRingEtype``. It is never learned or looked up, and it passes Blocking ports. Its layout (60 bytes before the FCS, fields most significant byte first):

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 5
     - Ring group address
   * - 6 to 11
     - Origin station address
   * - 12 to 13
     - Ring EtherType (reset value 0x88B5)
   * - 14
     - Type in bits [3:0]: 1 test, 2 topology change, 3 link down, 4 link up, 5 continuity
   * - 15
     - Flags, bit 0 set when the ring is open (manager state, or the change announced), or in a continuity frame when its sending port hears nothing
   * - 16 to 17
     - Sequence number, or in a continuity frame the sender's topology-change sequence
   * - 18 to 19
     - Last topology-change sequence
   * - 20
     - Port concerned
   * - 22 to 23
     - Closing round, in test frames and topology changes
   * - 24 to 27
     - Transmit timestamp, written by the sending MAC
   * - others
     - Zero

On a client (``CtrlRingManager`` clear), a good ring-control frame other than a continuity frame received on port 0 or 1 whose origin is not the station address is sent on the other ring port's ring-control queue, whatever that port's state (short of Disabled). A manager relays none. Continuity frames are never relayed and never reach the engine's frame input. Ring-control frames received on ports 2, 3 or 4 are dropped and counted nowhere.

CPU port
--------

The CPU sends frames on ``s_axis`` without FCS, one beat per 32-bit word, with ``s_axis_tlast_i`` on the last beat. ``s_axis_tkeep_i`` must be 0xF on every beat but the last, where it is 0x1, 0x3, 0x7 or 0xF. ``s_axis_tuser_i`` is sampled on the first beat. A frame of 14 to 1514 bytes (1518 when bytes 12 and 13 are 0x8100) is switched like a received frame, and the transmitting MAC pads it and adds the FCS. A frame that breaks a length or keep rule is dropped and counted in ``RegCntCpuTxErr``. A CPU frame that matches the ring-control rule is dropped, directed or not. ``s_axis_tready_o`` is low while the switch cannot take a beat, and always while the core is in reset.

Frames for port 4 are written into the CPU receive ring, a 16 KiB memory of its own divided into 64 pages of 256 bytes, and streamed from there on ``m_axis``. This follows the paged receive ring of the legacy adapter (the register description "Internal adapter registers", paragraphs on PSTART, PSTOP, BNRY and CURR). The ring uses pages ``RegRxStart`` to ``RegRxStop`` - 1, and the page after the last one is ``RegRxStart``. A frame of L bytes (without FCS) takes P = ceil((L + 4) / 256) pages, starting at page ``RegRxCurrent``. Its first word is a header: bits [7:0] status (bit 0 set, bit 5 set for a group destination address), bits [15:8] the page after the frame, bits [31:16] L. The frame's bytes follow from the second word on.

A frame is stored only if its P pages are free, that is P is at most the ring's pages minus ``RegRxUsed``. A frame that does not fit is dropped whole, sets the overflow interrupt cause and is counted in ``RegCntCpuRxOverflow``. A frame that exactly fills the free pages is stored. When a frame has been written, ``RegRxCurrent`` moves to the page after it and ``RegRxUsed`` grows by P, and one cycle later the frame-stored cause is set.

The ring streams stored frames in order on ``m_axis``: the header as the first beat, then the frame's bytes, with ``m_axis_tkeep_o`` marking the valid bytes of the last beat and ``m_axis_tlast_o`` on it. When the last beat has been taken, ``RegRxBoundary`` moves to the frame's next page and ``RegRxUsed`` falls by P. A CPU that holds ``m_axis_tready_i`` low therefore fills the ring, and further frames for it are dropped as overflow. The shared buffer never waits for the CPU.

``RegRxCtrl`` bit 0 starts and stops the ring. Starting it (writing 1 while it is stopped) empties it: ``RegRxBoundary`` is set to ``RegRxCurrent`` and ``RegRxUsed`` to 0. While it is stopped, frames for port 4 are dropped and counted in ``RegCntCpuRxDrop``, a frame already being written is completed, and a frame already being streamed is streamed to its end. ``RegRxStart``, ``RegRxStop`` and ``RegRxCurrent`` can be written only while the ring is stopped, not while a start waits. A write to any of them while it runs ends with PSLVERR and changes nothing. A ring whose stop page is not above its start page stores nothing, and every frame for it counts as overflow.

Some finer points follow from the implementation:

* The fit is checked page by page as a frame is written, against the pages free at that moment. A frame that reaches a page that is not free is dropped whole at its end and counted as overflow.
* A frame counts as dropped while stopped when the ring is stopped, or a start is still waiting, at its first word.
* After a stop, a frame whose header beat is already on ``m_axis`` is streamed to its end. Stored frames not yet presented stay held until the next start empties them.
* A start takes effect only once no frame is being written into the ring and no presented frame is unfinished on ``m_axis``. Until then ``RegRxCtrl`` reads 1 and frames are dropped as while stopped, so a CPU that holds ``m_axis_tready_i`` low delays a start for as long as it holds it.
* ``RegRxStart`` and ``RegRxStop`` take effect at the next start, a ``RegRxStop`` above 64 acts as 64, and a start with ``RegRxCurrent`` outside the ring sets the current and boundary pages to ``RegRxStart``. A frame that finishes after a stop still moves ``RegRxCurrent``, and a software write in the same cycle wins. Writes to ``RegRxBoundary`` and ``RegRxUsed`` end with PSLVERR.
* The egress side is held for one cycle after the last word of each stored frame while the header is written.

``irq_o`` follows ``RegIrqStatus`` and ``RegIrqMask`` one cycle later. The counter cause is set once when any counter reaches 0xFFFF_FFFF, and again only after that counter has been cleared and reaches it again. The link cause is set on every edge of a port's link status, including a link that comes up after a core reset.

Interrupts
----------

``RegIrqStatus`` holds one bit per cause, set by hardware and cleared by writing 1 to it. ``irq_o`` is high while any bit set in ``RegIrqStatus`` is also set in ``RegIrqMask``. A cause that arrives in the same cycle as a write that clears it stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - A frame was stored in the CPU receive ring
   * - 1
     - A CPU transmit frame was dropped for its length or keep
   * - 2
     - A frame for the CPU was dropped because the ring was full
   * - 3
     - A counter reached 0xFFFF_FFFF
   * - 4
     - Ring state change (set by the ring engine)
   * - 5
     - Test-frame loss (set by the ring engine)
   * - 6
     - Another manager seen (set by the ring engine)
   * - 7
     - The link of port 0, 1, 2 or 3 went up or down

Buffer and queues
-----------------

Frames are stored in 512 cells of 128 bytes. A frame keeps its cells until its last destination has sent or discarded it. Eight cells are held back for ring-control frames received on ports 0 and 1 or made by the ring engine: any other frame can take a cell only while more than eight are free. A frame that cannot get a cell is truncated and dropped, and ``RegCntNoCell`` counts it.

Ports 0 and 1 have a ring-control queue and four data queues. Ports 2 to 4 have four data queues. At enqueue, each destination accepts a data frame only if the queue's depth (the cells of the frames waiting in it, not of the frame being sent or sent again) plus the frame's cells stays within the queue's threshold register. A ring-control queue holds at most two frames, of which at most one is a test frame. A refused destination is dropped and counted in that port's tail-drop counter, while the other destinations still get the frame.

Each port sends by strict priority: the ring-control queue, then data queues 3, 2, 1 and 0. Frames from one ingress port that go to one egress queue leave in the order they arrived. Nothing else about order is promised.

At dequeue, a data frame is discarded instead of sent when its port is not Forwarding, or when the port has been flushed since the lookup that chose the frame's destinations. A ring-control frame is discarded when its port is Disabled. Discards are counted in the port's discard counter, and a port keeps draining discarded frames so that a dead port never holds cells.

Each egress unit sees every flush of its port as a step of the port's epoch, and marks every data frame then in its queues as stale, so a flush purges them however many flushes follow. A data frame also loses, at enqueue, every destination that was flushed since its lookup (or since its decision, for a directed CPU frame), however many flushes come between, and each destination lost this way is counted in that port's discard counter. A flush in the enqueue cycle itself is caught at dequeue by the epoch that the queue entry carries.

Forwarding database
-------------------

The table has 2,048 entries in 512 sets of four ways. The set of an address is ``lrs_pkg::fdb_hash``, the XOR of the address's 9-bit slices (bits [8:0], [17:9], [26:18], [35:27], [44:36] and [47:45]). An entry is live if it is valid and either static or learned in its port's current flush epoch.

Learning puts the source address into the way that already holds it, live or not, unless that entry is static. Otherwise it takes the lowest free way (invalid, or dynamic and not live). With no free way the learn is refused and ``RegCntLearnFull`` counts it. An address is never held in two ways.

Software commands (``RegFdbCmd``) read, add or delete one entry by address. Add writes the given port and static bit into the way that holds the address or the lowest free way, and fails with result FULL if there is none. Delete invalidates the entry, and read and delete report NOT_FOUND when the address is absent.

A flush of a port mask (``RegFdbFlush``, or the ring engine) steps the flush epoch of each port in the mask. Every dynamic entry of those ports is dead for every lookup compared after the flush cycle, well within the 16-cycle bound. Every flush steps the epoch, so every flush also purges the frames queued for those ports (see Buffer and queues). A background scrub reads sets 0 to 511 in order and invalidates every dead dynamic way of a set in one write. It runs while any port has retired epochs that can still be in the table.

A port may have at most 15 retired epochs in the table. The flush that would retire a 16th puts the port into the all-dead state instead: all its dynamic entries are dead, its learns are refused (not counted as full), and a software add of a dynamic entry for it returns FULL. The state ends at the end of the first complete scrub pass that started after the port's latest flush, so a flush during the state restarts the wait.

Every request goes through one in-order pipeline and gets exactly one response, 4 cycles after it is accepted when nothing stalls. After a core reset the table is cleared in 512 cycles, during which no request is accepted. A lookup whose destination and source hash to different sets reads both sets back to back, and both are judged with the epochs of the lookup, so a learn that crosses a flush writes an epoch that is already dead. A learn that would change nothing writes nothing.

Dynamic entries age. ``RegFdbAgePeriod`` holds the aging period in milliseconds, and 0 turns aging off. At the start of every period the scrub walks all 512 sets once: a live dynamic entry whose age bit is set has it cleared, and one whose age bit is already clear is removed. Every learn of the address, and every software add, sets the age bit again. An idle dynamic entry is therefore removed between one and two periods after its last learn, give or take the time a pass takes (515 cycles on an idle table, up to about 9,200 cycles under full load). A new period value takes effect at the first millisecond at which the running count reaches or has passed it, and writing 0 also drops a pass that is due but not started. Static entries never age and are never flushed.

Software commands behave as follows. READ returns a live entry with result OK, else NOT_FOUND. ADD writes the port, static bit, the port's current epoch and the age bit, which a read then shows. DELETE invalidates the address whatever its state and returns OK if the entry was live, else NOT_FOUND. Only a read loads ``RegFdbEntry``, with every field of the entry found, or zero when the result is NOT_FOUND. Add and delete leave it as it was.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Requests
     - Outcome
   * - One FDB set
     - A lookup with learn, a software command and the scrub
     - They enter one pipeline one at a time. A request for a set with an update still in flight waits, so each sees the complete result of every earlier one. Between lookups and software commands, the one not served last goes first when both are waiting. The scrub takes idle slots, and one slot in every 16 when it has been refused 15 times in a row.
   * - One address learned from two ports
     - Back-to-back learns
     - The later learn wins. The address stays in one way.
   * - FDB flush and lookup
     - A flush command and a lookup in flight
     - A lookup compared 16 or more cycles after the flush sees the flushed entries dead. A frame looked up before the flush loses the flushed destinations at enqueue, or is discarded at dequeue if it was already queued.
   * - One egress queue
     - Enqueues from several sources
     - Frames are enqueued one at a time in the order the forwarding decision completes.
   * - Buffer RAM
     - Five ingress writers, the ring-engine writer, five egress readers
     - Round robin over eleven requesters, one access per cycle, each served at least once in 11 cycles.
   * - One cell
     - Release of the last reference and a new allocation
     - A cell is allocated only after it is back on the free list. No cell is ever in two frames.
   * - A counter register
     - An APB write (clear) and a counted event in one cycle
     - The counter is cleared and the event is counted after it, so it reads 1.
   * - Any other register
     - An APB write and a hardware update
     - No other register has a hardware update.

Registers
---------

APB4 access has no wait states: ``pready_o`` is high in every access phase, except while the core is in reset and just after it. A read returns the value the register held in its setup phase (the cycle with ``psel_i`` high and ``penable_i`` low), so an event counted in the access phase shows in the next read. While ``pready_o`` is held low after a reset the sample is taken again in every waiting cycle, so such a read returns the value of the cycle before the access completes. ``prdata_o`` and ``pslverr_o`` are zero outside access phases. A write takes effect at the end of its access phase, so a read that follows it on the bus sees the written value. The reset is released through a two-stage synchronizer, so an access that starts in the first cycle after ``rst_ni`` rises waits at most two cycles. An access ends with ``pslverr_o`` high, writes nothing and reads zero when its address is not in the table, when it writes a read-only register (``RegId``, ``RegVersion``, ``RegPortStatus``, ``RegFreeCells``, ``RegRxBoundary``, ``RegRxUsed``, the ring-control queue thresholds and the ring status, sequence, miss and round-trip registers), when it writes a ring protocol register (``RegRingInterval``, ``RegRingThreshold``, ``RegRingRepeat``, ``RegRingWindow``) while the ring engine is enabled, or when it reads ``RegFdbFlush``. Byte strobes apply to writable registers, and a write with no strobe set does nothing. ``RegFdbCmd``, ``RegFdbFlush`` and ``RegFdbEntry`` act only when ``pstrb_i[0]`` is set. The clamps of the ring protocol registers apply to the field after the byte strobes are merged, and bits outside the field are ignored (writing 0x8000 to ``RegRingInterval`` stores 50). A refused write of a protocol register ends with PSLVERR even when no strobe is set. Offsets +0xC of the round-trip register groups (0x32C and 0x33C) are unmapped. ``RegRingHold`` is not a protocol register and can be written while the engine is enabled.

A value of 3 in a ``RegPortState`` field reads back as written and acts as Disabled. A command written to ``RegFdbCmd`` while it is busy, including in the cycle its result arrives, is ignored, as is the code 3. The address, port and static bit are captured when a command starts. When a read command completes in the same cycle as a software write of ``RegFdbEntry``, the write's port and static bit win.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``RegId``
     - RO
     - 0x4C52_5357
     - Block identifier
   * - 0x004
     - ``RegVersion``
     - RO
     - 0x0001_0000
     - [31:16] major and [15:0] minor release, 1.0 here
   * - 0x008
     - ``RegCtrl``
     - RW
     - 0x0000_0001
     - [0] CPU receives broadcast, [1] CPU promiscuous, [2] ring manager role, which keeps its value on a write while the ring engine is enabled
   * - 0x00C
     - ``RegStationLo``
     - RW
     - 0
     - Station address bits [31:0]
   * - 0x010
     - ``RegStationHi``
     - RW
     - 0
     - [15:0] station address bits [47:32]
   * - 0x014
     - ``RegMcastLo``
     - RW
     - 0
     - Multicast bins 31 to 0
   * - 0x018
     - ``RegMcastHi``
     - RW
     - 0
     - Multicast bins 63 to 32
   * - 0x01C
     - ``RegPcpMap``
     - RW
     - 0x0000_FA50
     - [2p+1:2p] queue for PCP p
   * - 0x020
     - ``RegRingEtype``
     - RW
     - 0x0000_88B5
     - [15:0] ring EtherType
   * - 0x024
     - ``RegRingGroupLo``
     - RW
     - 0x5253_0001
     - Ring group address bits [31:0]
   * - 0x028
     - ``RegRingGroupHi``
     - RW
     - 0x0000_034C
     - [15:0] ring group address bits [47:32]
   * - 0x030
     - ``RegPortState``
     - RW
     - 0x0000_02A5
     - [2n+1:2n] state of port n: 0 Disabled, 1 Blocking, 2 Forwarding
   * - 0x034
     - ``RegPortStatus``
     - RO
     - 
     - [2n+1:2n] effective state of port n, [16+n] link up and [20+n] RMII domain in reset of port n (ports 0 to 3)
   * - 0x038
     - ``RegDefaultPrio``
     - RW
     - 0
     - [2n+1:2n] queue of untagged frames from port n
   * - 0x040
     - ``RegFdbMacLo``
     - RW
     - 0
     - Command address bits [31:0]
   * - 0x044
     - ``RegFdbMacHi``
     - RW
     - 0
     - [15:0] command address bits [47:32]
   * - 0x048
     - ``RegFdbEntry``
     - RW
     - 0
     - [2:0] port, [3] static, [7:4] epoch (RO), [8] age (RO), [9] valid (RO). A read command loads every field with the entry found. An add must name port 0 to 4
   * - 0x04C
     - ``RegFdbCmd``
     - RW
     - 0
     - Write [1:0]: 0 read, 1 add, 2 delete. Read: [31] busy, [1:0] result 0 OK, 1 NOT_FOUND, 2 FULL
   * - 0x050
     - ``RegFdbFlush``
     - WO
     - 
     - [4:0] flush the ports in the mask
   * - 0x054
     - ``RegFdbAgePeriod``
     - RW
     - 300,000
     - [19:0] aging period in milliseconds, 0 turns aging off
   * - 0x060
     - ``RegCntLearnFull``
     - RC
     - 0
     - Learns refused by a full set
   * - 0x064
     - ``RegCntNoCell``
     - RC
     - 0
     - Frames truncated for lack of a cell
   * - 0x068
     - ``RegFreeCells``
     - RO
     - 512
     - Free cells
   * - 0x06C
     - ``RegCntCpuTxErr``
     - RC
     - 0
     - CPU frames dropped for their length or keep
   * - 0x070
     - ``RegCntCpuRxOverflow``
     - RC
     - 0
     - Frames for the CPU dropped because the receive ring was full
   * - 0x074
     - ``RegCntCpuRxDrop``
     - RC
     - 0
     - Frames for the CPU dropped while the receive ring was stopped
   * - 0x080 + 0x10 n
     - ``RegPortCnt`` n
     - RC
     - 0
     - +0 blocked, +4 tail drop, +8 discard, for port n
   * - 0x0D0
     - ``RegRxCtrl``
     - RW
     - 1
     - [0] receive ring running
   * - 0x0D4
     - ``RegRxStart``
     - RW
     - 0
     - [5:0] first page of the ring, written only while stopped
   * - 0x0D8
     - ``RegRxStop``
     - RW
     - 64
     - [6:0] page after the last page of the ring, written only while stopped
   * - 0x0DC
     - ``RegRxCurrent``
     - RW
     - 0
     - [5:0] page where the next frame will start, written only while stopped
   * - 0x0E0
     - ``RegRxBoundary``
     - RO
     - 0
     - [5:0] first page of the oldest frame not yet streamed
   * - 0x0E4
     - ``RegRxUsed``
     - RO
     - 0
     - [6:0] pages holding frames not yet streamed
   * - 0x0E8
     - ``RegIrqStatus``
     - W1C
     - 0
     - [7:0] interrupt causes
   * - 0x0EC
     - ``RegIrqMask``
     - RW
     - 0
     - [7:0] interrupt enables
   * - 0x100 + 0x20 n + 4 q
     - ``RegThresh`` n, q
     - RW
     - 96
     - [9:0] tail-drop threshold in cells of queue q of port n. q = 4 is read only and reads 96 on every port. A ring-control queue is bounded by its two places
   * - 0x200 + 0x40 n + 4 k
     - ``RegMacCnt`` n, k
     - RC
     - 0
     - MAC counter k of port n, in this order: received frames, received bytes, sent frames, sent bytes, FCS, alignment, runt, oversize, RX_ER, aborted, FIFO overflow, underrun. The received counters count every good frame, whatever the switch then does with it
   * - 0x300
     - ``RegRingCtrl``
     - RW
     - 0
     - [0] ring engine enabled, [1] primary is port 1 and secondary port 0. While [0] is set a write changes only [0]
   * - 0x304
     - ``RegRingInterval``
     - RW
     - 100
     - [14:0] test interval P in microseconds, stored clamped to 50 to 20,000
   * - 0x308
     - ``RegRingThreshold``
     - RW
     - 3
     - [3:0] miss threshold N, stored clamped to 2 to 8
   * - 0x30C
     - ``RegRingRepeat``
     - RW
     - 0x007C_0003
     - [3:0] sends of each topology change and report R, stored clamped to 1 to 15. [31:16] repeat spacing in microseconds, stored clamped to 124 or more
   * - 0x310
     - ``RegRingWindow``
     - RW
     - 16
     - [15:0] drop window margin in microseconds
   * - 0x314
     - ``RegRingStatus``
     - RO
     - 0
     - [1:0] ring state (0 disabled, 1 closed, 2 open, 3 loss), [2] another manager seen, [3] one-way loss, [5:4] ring port 0 and 1 held, [6] restart hold, [8:7] ring port 0 and 1 silent
   * - 0x318
     - ``RegRingSeq``
     - RO
     - 0
     - [15:0] test sequence, [31:16] topology-change sequence (sent by a manager, latest seen by a client)
   * - 0x31C
     - ``RegRingMiss``
     - RO
     - 0
     - [3:0] shared miss count, [7:4] direction 0, [11:8] direction 1
   * - 0x320 + 0x10 d
     - ``RegRingRtt`` d
     - RO
     - 
     - +0 last, +4 minimum, +8 maximum round trip of direction d in core cycles (minimum 0xFFFF_FFFF and the others 0 until a test frame returns)
   * - 0x340 + 4 k
     - ``RegRingCnt`` k
     - RC
     - 0
     - Ring counter k, in this order: test frames sent, test frames returned, test frames lost, late test frames, ring opened, ring closed, topology changes sent, topology changes received, link-down reports sent, link-down reports received, link-up reports sent, link-up reports received, stale link-down reports, test frames of another manager, data frames dropped in a drop window, loss state entered
   * - 0x380
     - ``RegRingHold``
     - RW
     - 2,400
     - [15:0] restart hold H in microseconds

RC registers are counters. They saturate at 0xFFFF_FFFF, and a write of any value with any byte strobe set clears the whole counter. Byte counters count the bytes from the destination address up to but not including the FCS, padding included on transmit.

Ring engine
-----------

The ring engine runs the ring protocol on ports 0 and 1. ``RegCtrl`` bit 2 makes the switch the ring manager, and a clear bit makes it a client. ``RegRingCtrl`` bit 0 enables the engine. The manager has a primary and a secondary ring port, port 0 and port 1 unless ``RegRingCtrl`` bit 1 swaps them. In the text below P is ``RegRingInterval``, N is ``RegRingThreshold``, R is the repeat count and S the repeat spacing of ``RegRingRepeat``, and W is ``RegRingWindow``. All engine timers count the 1 µs tick of the time base, so a timer of T µs ends between T - 1 and T µs after it starts. A ring has at most 16 switches, the manager included.

While the engine is disabled, ports 0 and 1 take their state from ``RegPortState``, the engine sends nothing and counts nothing in ``RegRingCnt``, and ``RegRingStatus`` reads 0. A client relays ring-control frames whether or not its engine is enabled, and a disabled one counts none of them. Enabling the engine (bit 0 from 0 to 1) starts it from its reset state: both sequences 0, every count 0, no port held, no drop window, and round-trip minimum 0xFFFF_FFFF, maximum and last 0. A client starts in the cycle after the write's access phase, and so does a manager unless the restart hold below delays it. Ports 0 and 1 are Blocking from that cycle up to and including the cycle in which the engine starts, and follow the engine from the next cycle.

Disabling the engine (bit 0 from 1 to 0) stops it in the cycle after the write's access phase. The counts, flushes and interrupt causes that it decided up to and including that access phase still take effect, and nothing that it would have done later does. A round that lost both its frames counts them in two consecutive cycles, so a disable that falls between the two counts one. A frame that the generator has already taken is written into the buffer whole and counted as sent, and it is offered to the ring-control queue of each ring port it was taken for. The disable drops the hold on those places (see Urgent frames), so the frame is accepted or refused there as a relayed frame would be, and an accepted one leaves unless its port is Disabled when the frame reaches the head of its queue. A frame still waiting for the generator is dropped and not counted, and so is every repeat that has not been taken. From the cycle after the write, ports 0 and 1 take their ``RegPortState`` states (the reset value blocks both), held ports and returned marks are forgotten, and both drop windows are closed, so a data frame that ends after the write is not dropped in a window. From the first read after the write, ``RegRingStatus``, ``RegRingSeq`` and ``RegRingMiss`` read 0 and the round-trip registers read their reset values. ``RegRingCnt`` keeps its counts, which only a write or a core reset clears. Note that the written states apply at once, so software that disables a manager on a closed ring should leave one ring port Blocking in ``RegPortState``.

Restart hold
~~~~~~~~~~~~

A manager that stops leaves test frames and topology changes on the ring, and when it starts again its sequences begin at 0. An old frame still on the ring then looks newer than the restarted ones at a client, where it can act as a topology change and release a held port. We therefore keep a manager from starting until the ring has been quiet for the restart hold H, set in ``RegRingHold`` in microseconds. The reset value of 2,400 µs allows 150 µs for each of the 16 switches of the largest ring.

The engine counts the quiet time in 1 µs ticks. The count starts again from 0 at the end of a core reset and whenever ``RegRingCtrl`` bit 0 goes from 1 to 0, and it stops at 65,535. An enable in the client role starts the engine at once. An enable in the manager role starts it only when the count is at least H, and until then the manager is held:

* ``RegRingStatus`` reads 0x40 (state disabled, bit 6 set), ``RegRingSeq`` and ``RegRingMiss`` read 0 and the round-trip registers read their reset values;
* ports 0 and 1 are Blocking, or Disabled while their link is down;
* the engine sends nothing but continuity frames, flushes nothing, opens no drop window, counts nothing and raises no interrupt.

The count is compared with H in every cycle, except in the cycle in which the enable falls, and the engine starts in the cycle after the first compare that finds the count at least H, exactly as an enable written in the cycle before would start it. An enable that returns in the cycle right after the fall therefore waits one cycle even with H = 0, which APB writes, at least two cycles apart, never give. From then on the count and H have no effect until the next disable. A lower value written during a hold therefore takes effect at once, and writing 0 starts a held manager in the second cycle after the write's access phase. Clearing the enable during a hold ends it without a start and restarts the count. For the other registers a held manager counts as enabled, so the role and the ring protocol registers cannot be written. For example, with H = 2,400 a manager disabled at time 0 and enabled again at 1,000 µs is held until between 2,399 and 2,400 µs and then starts, and one enabled 2,400 µs or more after the disable starts at once. A manager enabled right after a core reset is held for 2,400 µs. Software that knows that the whole ring has just been powered up, so that no earlier frame can be on it, may write 0 to ``RegRingHold`` and start at once.

Port states
~~~~~~~~~~~

A ring port is Disabled while its link is down, its RMII domain is in reset, or it is silent (see Link continuity). A Disabled ring port still receives ring-control frames. The engine takes them, and a client relays them. Otherwise the engine sets it Blocking or Forwarding:

.. list-table::
   :header-rows: 1

   * - Role
     - Port
     - State while the port is up
   * - Manager
     - primary
     - Forwarding, except after a return (see below)
   * - Manager
     - secondary
     - Blocking while the ring state is closed or loss, or while another manager is seen. Forwarding while the ring is open, except after a return
   * - Client
     - either
     - Blocking while held, otherwise Forwarding

A manager ring port that leaves Disabled comes up Blocking and is marked returned. The mark of a returned primary clears, and the port follows the table again, as soon as the secondary port is Blocking. The mark of a returned secondary clears once the ring state blocks it anyway (closed or loss, or another manager seen), so a secondary that returns on an open ring stays Blocking until the ring closes. Either mark also clears when an urgent round that started after the return ends with neither of its frames back while a ring port is known to be Disabled (see Opening and closing). The first round that the 140 µs spacing below allows after a return is urgent, and it carries the locate flag.

A ring port shows Blocking in its first cycle after leaving Disabled, and the state these rules give from the next cycle. A secondary that is Disabled does not count as Blocking. When both manager ring ports leave Disabled in the same cycle, the secondary comes up Blocking, so the primary's mark clears at once. From the next cycle the primary is Forwarding and the secondary Blocking, and ``RegRingStatus`` shows at most the secondary as returned. Ports that return in different cycles end the same way. A primary that returns first stays Blocking and marked until the secondary comes up, when its mark clears, or until an urgent round that started after its return ends with neither frame back while the secondary, or another ring port, is known to be Disabled. A primary that returns while the secondary is up and Blocking is Forwarding from the cycle after it comes up. A return made after the urgent round of an earlier return has started asks for another urgent round.

Link continuity
~~~~~~~~~~~~~~~

A ring link can stop carrying frames while the PHYs at both ends keep their links up, for example when every frame is lost to bit errors. The manager opens the ring only at a ring port that is known to be Disabled (see Opening and closing), so such a link has to be found at its ends. We therefore have the two ends of every ring link watch each other. A port that hears nothing from its neighbour is taken as failed, exactly as if its link had gone down, and when frames come back it returns through the usual rules for a port that leaves Disabled (held by a client, returned on a manager) until the manager has blocked its secondary again.

Each ring port sends a continuity frame when no word has been handed to its MAC for 10 µs, so a working link never goes more than about 10 µs without a frame starting in each direction. Every word handed over restarts that count, so it never runs out in the middle of a frame. This happens while ``RegRingCtrl`` bit 0 is set, a manager in its restart hold included, and the port's link is up and its RMII domain out of reset, whatever the port's state. A continuity frame follows the ring-control layout with type 5, the sending port (0 or 1) in byte 20, the switch's topology-change sequence in bytes 16 and 17 (see Drop windows), and zero in bytes 18 and 19 and 24 to 27. Its flag bit 0 is set while the sending port hears nothing (see below), and its other flag bits are zero. It is made at the port's MAC interface, not in the buffer, so it takes no cell and no place in a queue, it is never cut, and it is counted in ``RegRingCnt`` nowhere. A frame from the queues that becomes ready while a continuity frame is being handed over waits for it, at most one 64-byte frame time. A frame from the queues that is ready in the cycle in which the count runs out goes first, and the count starts again after it. The MAC sends and counts it as any other frame, and the receiving MAC counts it as a received frame.

While the engine runs (enabled, and past the restart hold on a manager), it finds a ring port silent when either holds:

* no word of any frame, good or bad, has reached the core from the port for 30 µs. Every word restarts the count, so a long frame that is still arriving keeps the port heard. At the pins this is 29 to 31 µs without a frame, measured from the end of the last one;
* two frames in a row have arrived with an FCS, alignment or RX_ER error, without a good frame between them. A frame that ends with the complemented FCS (a sender's abort, whatever counter it is counted in) counts neither as such an error nor as good, so the data frames that urgent frames cut never make a port silent. A runt or an oversize frame counts as such an error only when it carries RX_ER, and a frame lost to a receive FIFO overflow never does. None of these counts as good either.

On an idle link a continuity frame starts every 12 µs at the pins, because the count runs from the handover of the last word, about 2 µs after the SFD while the MAC still sends the frame from its FIFO. One frame lost whole leaves a gap of about 19 µs from the end of the last frame to the next SFD and does not make the port silent. Two lost in a row leave about 31 µs, at the edge of the silence count, so the port may or may not become silent, and three lost in a row always make it silent.

A port that hears nothing by these rules sets flag bit 0 in its continuity frames, and a port that receives a good continuity frame with that bit set is silent as well, because its neighbour does not hear it. A link that stops in one direction only is therefore taken as failed at both of its ends, just as one that stops in both. The port that hears nothing stops doing so at the end of the next good frame it receives, and then sends a continuity frame without the flag at once, after the frame being handed over and ahead of any other frame from the queues. A frame from the queues counts as being handed over once its first word is offered to the MAC, and a continuity frame whose flag byte has not yet been handed over at that moment goes out without the flag and is that frame. The other end stops being silent at the end of the next good continuity frame without the flag. A port is silent while either holds.

A silent port is Disabled: it forwards nothing, the engine takes it as down (a client flushes and reports it, a manager opens), and its ring-control queue discards as that of any Disabled port. It still sends continuity frames and still receives. When neither of the two holds any more it stops being silent, and from the next cycle it follows the rules for a ring port that leaves Disabled. A good frame that ends in the cycle in which the silence would begin wins, and the port does not become silent. After a repair of a link that stopped both ways, each end first hears the other's flagged continuity frames, sends its own without the flag, and is silent until the first unflagged one arrives, which takes at most two send counts and a frame time. A silent port whose link goes down or whose RMII domain is reset stops being silent, and when the link returns both of its watches start again from zero. The send count starts again from zero at the engine's enable, and the silence count and the error run when the engine starts to run (at the enable on a client, at the end of the restart hold on a manager). All three also start again from zero when a port's link returns and when its RMII reset ends, so a port sends its first continuity frame 9 to 10 µs after any of these if nothing else is sent, and counts as heard at that moment with no error seen. A flagged continuity frame that arrives during a manager's restart hold is ignored. ``RegRingStatus`` bits 7 and 8 show ports 0 and 1 silent. A disabled engine finds no port silent.

Every switch of a ring must therefore run its engine. A neighbour whose engine is disabled sends no continuity frames, so the port facing it is silent whenever that neighbour sends nothing for 30 µs, and it comes back held with the neighbour's next good frame. A port whose last continuity frame from that neighbour was flagged stays silent until the neighbour's engine runs again and sends one without the flag. Software that disables the engine of a switch on a ring should therefore also set its ports 0 and 1 Disabled in ``RegPortState`` (value 3), so that it sends nothing on them.

Frames the engine sends
~~~~~~~~~~~~~~~~~~~~~~~

Every frame follows the ring-control layout. Bytes 6 to 11 carry the station address. Each frame is stored once and sent on every ring port in its port set that is not Disabled. The engine waits for room in the ring-control queues instead of dropping its own frames, holds that room until its frame arrives (see Urgent frames), and has at most one frame between its generator and the queues at a time. When several frames are due, link-down reports go first, then topology changes, test frames and link-up reports.

.. list-table::
   :header-rows: 1

   * - Frame
     - Type
     - Flags
     - Bytes 16 and 17
     - Bytes 18 and 19
     - Byte 20
     - Ports
     - Urgent
   * - Test
     - 1
     - [0] ring state not closed, [1] urgent round, [2] locate, [3] restart
     - round sequence
     - topology-change sequence
     - 0
     - both
     - when the round is urgent
   * - Topology change
     - 2
     - [0] open, [2] release
     - topology-change sequence
     - same sequence, or for a release the failed round's sequence
     - 0
     - both
     - when marked open
   * - Link-down report
     - 3
     - [3] sequences unknown
     - last test sequence seen
     - last topology-change sequence seen
     - failed port
     - the other ring port
     - yes
   * - Link-up report
     - 4
     - 0
     - test sequence noted at the return
     - topology-change sequence noted at the return
     - returned port
     - both
     - no

Test frames and topology changes carry the manager's closing round in bytes 22 and 23 (see Opening and closing), and the other frames zero. The transmitting MAC writes its SFD time into bytes 24 to 27 of test frames only. A relayed frame keeps its bytes. Every flush that the engine makes covers ports 0 and 1. ``RegRingCnt`` counts each frame that the engine sends once, whatever the number of ports it goes out on, and it counts a lost test frame once per direction.

Urgent frames
~~~~~~~~~~~~~

A ring-control frame is urgent when it is a link-down report, a topology change marked open, or a test frame of an urgent round, whether the engine made it or a client relays it. A ring-control queue sends its urgent frames before its other frames, and frames of equal urgency in arrival order. When an urgent frame is queued on a ring port while a data frame is being handed to that port's MAC, the data frame is cut short at once. The MAC ends it with the complement of its FCS, so the receiver drops it and counts it as aborted (or as a runt when it was cut before 64 bytes), and the urgent frame follows after the inter-frame gap. The sending MAC counts a cut frame in none of its transmit counters, and the frame is counted once it has been sent whole. The aborted frame is then sent again from its first byte, once the ring-control queue is empty, if the port is still Forwarding and has not been flushed since the frame's lookup. Otherwise it is discarded and counted in the port's discard counter. A data frame whose last byte has already been handed to the MAC is not cut. A port takes its next frame from its queue when the last byte of the frame before has been handed to the MAC, about 4 µs before that frame ends on the pins. The wait of an urgent frame on each hop is therefore bounded by the MAC transmit FIFO, one FCS, one inter-frame gap, and at most one ring-control frame or continuity frame already being sent.

A link that goes down does not cut the data frame in transmission on its port. The MAC sends the rest of the frame into the failed link and counts it as sent, and the frame is not sent again. A client still queues the ring-control frames it relays on a Disabled port, and they are discarded as they reach the head of the queue. An urgent one cuts the data frame only if the MAC takes a word before that discard, so the frame may end with the complemented FCS or be sent whole. A data frame cut in this way, or cut before the link went down and not sent again by then, is discarded and counted in the port's discard counter, because the port is not Forwarding when the frame is tried again.

A ring-control queue has one place for a test frame and one for a frame of another type, and a frame being sent keeps its place until it has been handed to the MAC, so the queue never holds more than two frames. A test frame that arrives while another test frame waits replaces it, and the one replaced is released unsent and counted as a discard. A test frame that arrives while another test frame is being sent cuts that frame short, as an urgent frame cuts a data frame, and takes its place. The cut frame is not sent again and is counted as a discard. A frame of another type that arrives while its place is taken is dropped and counted as a tail drop, except that an urgent frame replaces a waiting frame that is not urgent (counted as a discard). The engine waits for its frame's place instead: its test frames take their place as a relayed one would, and its other frames wait until they would be accepted. A frame dropped this way is made good by the repeats and the next round.

The generator takes a frame of another type than a test frame only when the places of all its ports would accept it, but the frame reaches the queues 30 to 45 cycles later, after it has been written into the buffer and classified. The generator therefore holds the place for other frames on each port of the frame, from the cycle in which it takes the frame up to and including the cycle after the frame's enqueue. A held place is kept for the engine's frame as though that frame already waited there:

* The engine's own frame (the classifier marks the frames of the generator's source) is accepted or refused by the rules above.
* Any other frame of another type offered to a held place is dropped and counted as a tail drop, because it finds the place taken.
* The exception is an urgent frame offered while the held frame is not urgent. It is accepted as usual (into the free place, or replacing a waiting frame that is not urgent), because it would have replaced the engine's frame had that frame been queued at its take. The engine's frame is then refused on that port, counted as a tail drop there, and still counted as sent in ``RegRingCnt``.
* While the held frame is urgent and a frame that is not urgent waits in the place, that waiting frame is not started, and neither is any ring-control frame behind it, so the engine's frame finds it waiting and replaces it. Data frames can be started meanwhile, and the engine's frame cuts them as any urgent frame does.

A test frame raises no hold, and a hold never refuses a test frame. Disabling the engine drops every hold from the cycle after the write's access phase, and a core reset clears them, so no place stays held for a frame that the engine no longer owns. A held place whose port becomes Disabled stays held, and the frames in it are discarded at the head of the queue as usual.

The hold drops no urgent relayed frame that these rules would have kept had the engine's frame reached the queue in the cycle of its take. Only a client relays, and the only urgent frames a client makes are link-down reports. A report goes out on the ring port opposite the failed one, and the frames relayed into that port arrive through the failed link, so they meet the report only once that link has returned. For example, a client whose port 1 comes back while it is still repeating link-down reports on port 0 can receive on port 1 the topology change marked open that ends them. If that frame reaches port 0's queue while a report holds the place, it is dropped there, exactly as when it arrives behind a report already waiting, and the neighbour gets the change from the manager's repeats.

A replaced frame leaves through the port's release register, which it shares with the frames that the port has finished sending and the queue heads it discards. Each place keeps up to two replaced frames until they are handed to that register. A frame replaced in cycle t (the enqueue cycle of the frame that replaces it) waits from cycle t + 1 until the cycle in which it is handed over, which is the cycle in which it is counted as a discard and the cycle before the port requests its release. It is handed over in the first cycle from t + 1 in which no release request of the port is pending, the reader has no finished frame to release, and no replaced frame ahead of it waits. The replaced frames of the test place go first, oldest first, then those of the other place, and a queue head to be discarded waits while any replaced frame waits. A frame offered in any cycle is accepted or refused as if no replaced frame waited, unless both registers of its place hold a waiting frame at the start of that cycle (one handed over in that cycle still counts). In that case a frame that would replace another in the place is refused and counted as a tail drop, while a frame that would take a free place or cut a test frame being sent is accepted as usual. For example, a test frame that replaces a waiting one in cycle t, while a release request of the port is pending up to cycle t + 4 and the reader has nothing to release, leaves its replaced frame waiting in cycles t + 1 to t + 5, and it is handed over in cycle t + 5. A second test frame offered in any of those cycles replaces the waiting test frame and is accepted, and a third one offered while both replaced frames still wait is refused. In the switch a test place is replaced at most once per 64-byte frame time (430 cycles), because only a client relays test frames and only a manager makes them, and the place for other frames at most once per frame it sends, because the urgent frame that replaces cannot be replaced in turn. A replaced frame waits only for the port's own release and the releases that the queue manager serves before it, so no frame is refused this way there.

Test rounds
~~~~~~~~~~~

The manager starts a round every P µs, the first one within 2 µs of the enable. Each round takes the next test sequence (the first round is 1) and sends one test frame on each ring port that is not Disabled. Direction d is the frame sent on port d, which returns on the other ring port.

An own test frame (origin equal to the station address) that arrives on the other ring port with the sequence of the round under way has returned. Its round trip is the receive SFD time minus the time carried in bytes 24 to 27, in core cycles, and it updates the last, minimum and maximum round trip of its direction. A return clears the shared miss count and the count of its direction. Any other own test frame is late, and it is counted and otherwise ignored.

A normal round ends when the next round starts. An urgent round ends U = max(P/2, 60) µs after it starts (P/2 rounded down), and the next round starts P µs after it, or when it ends if that is later. A return in the cycle in which its round ends still counts. At the end of a round, each frame of the round that was sent and has not returned is lost. It is counted, and it adds one to the shared count and one to the count of its direction (each count stops at 15). The next round is urgent when the round that just ended lost a frame and at least 140 µs lie between the start of the last urgent round and the start of the next round, so a 1522-byte frame can pass between two urgent rounds.

A cable cut is found by its two ends within about 30 µs (see Link continuity), and their link-down reports open the ring. The rounds find it when every report is lost or taken as stale. For example, with P = 100 µs and N = 3, a cable cut just after round k passed it loses both frames of round k + 1, 100 µs later. The urgent round k + 2 carries the locate flag, the ends of the cut answer it with link-down reports that carry its sequence, and the first answer to arrive opens the ring, about 200 µs plus the answer's trip after the cut.

The minimum wait of 60 µs covers an urgent frame's trip around a ring of four switches under any data load, at about 11 µs per hop (a cut data frame and the gap after it, store-and-forward of the 64-byte frame, and the switch's own latency), or about 13.5 µs on a hop where a continuity frame is being sent ahead of it. On a longer ring P must be chosen so that P/2 covers the trip. A normal round under load can come back late, which only makes the next round urgent, so the load does not open an intact ring as long as the urgent trip stays within U.

The first test frames after an enable carry the restart flag (bit 3), and so does every round until one returns in both directions. A client that receives a test frame with the restart flag takes its test and topology-change sequences as the latest seen, even if they are older than its own, and notes them again for each held port, with the test sequence one less. When the client has already taken that test sequence from the other frame of the same round, a held port notes the sequence itself instead, because that frame may have passed the client before the port failed, and the round then does not show that the port's link carried frames after its return. Such a frame releases no held port, whatever its closing round. Every drop window wait of the client ends (see Drop windows), and if the frame's topology-change sequence differs from the client's, the client flushes ports 0 and 1 and opens the drop window of the other ring port. For each link failure whose reports it is still repeating, it takes the topology-change sequence and the test sequence before the frame's (one less), so a manager that was disabled and enabled again is not ignored because of its restarted sequences. Copies of such a report that still wait behind the one offered to the generator go out with the new sequences, and only the copy already offered keeps the old ones. The restart hold keeps the manager from starting while any of its earlier test frames or topology changes can still be on the ring. From the enable until a round returns in both directions, the manager takes a link-down report as stale (and counts it so) unless it carries no flag bit 3 and its test sequence lies between the first round since the enable that carried the locate flag and the current round, both included, and that round is kept as the round that last closed the ring. A link that is down at the enable is found in this way, through the answers to the locate flag.

Stored sequences are kept comparable. The manager counts the rounds since the ring last closed, and once 16,384 rounds have started no link-down report is stale. A round counts as newer than the opening when it started after the opening, which is kept as a flag, not compared by sequence. A round that starts in the cycle of the opening does not count as started after it.

Opening and closing
~~~~~~~~~~~~~~~~~~~

The manager's ring state is closed, open or loss, and it starts closed. It opens the ring only where a ring port is known to be Disabled, because such a port comes back Blocking (held on a client, returned on the manager) and so keeps the ring from becoming a loop once its link carries frames again. Test-frame loss alone does not show where the break is, or whether the outage that caused it is already over, so it never opens the ring. In the closed state the ring opens when:

* a link-down report arrives that is not stale (a report is stale when its bytes 16 and 17 are older than the sequence of the round that last closed the ring, and a stale report is counted and ignored);
* one of the manager's own ring ports becomes Disabled.

When a round ends with the shared count at N or more, and that round was urgent and lost a frame, the state becomes loss. When a round ends with one direction's count at N or more and the shared count below N, and that round was urgent and lost that direction's frame, the state becomes loss in one direction (one-way loss, ``RegRingStatus`` bit 3). In the loss state the secondary stays Blocking, the test-loss interrupt cause is set, and every test frame carries the locate flag, which asks each client with a Disabled ring port to report it again with the round's sequences (see Clients). A link whose first reports were lost or taken as stale is found in this way. The state waits for link-down indications, a report that is not stale or one of the manager's own ring ports becoming Disabled. Loss in both directions opens the ring on the first indication. One-way loss waits for indications from two ends, because its faulty link still carries frames one way and must be found at both ends. Reports with the same origin and failed port count as one end, so the repeats of one report never open the ring, and the indication from a second end opens it. One-way loss becomes loss in both directions when a round ends with the shared count at N or more on an urgent round that lost a frame, and an indication received during the one-way loss then opens the ring at once. Indications that arrive in the loss state while another manager is seen are kept, and the ring opens when ``RegRingStatus`` bit 2 clears if they are enough by then. In the closed state such an indication is not kept. A round that returns in both directions while both manager ring ports are up ends the loss state, and the state is closed again without a topology change. With a manager ring port down the state stays loss, because closing would leave the ring cut at that port and blocked at the secondary, and that port counts as one end.

A test frame carries the locate flag when, at the moment the engine offers it to the generator, the ring state is loss, or its round is urgent and the state is closed, or its round is the urgent round that a link-up report or a return of a manager ring port asks for. Like flag bit 0, the flag follows the state of that moment, so a round that starts in the cycle in which the loss state is entered carries it.

Opening takes one cycle. The secondary goes to Forwarding, ports 0 and 1 are flushed, both drop windows open, the topology-change sequence steps, the state becomes open, and the state-change interrupt cause is set. The topology change marked open is then sent R times, at once and then every S µs. Each repeat flushes ports 0 and 1 again and reopens both drop windows.

While the ring is open, rounds go on as before. The ring closes when a round that started after the opening returns in both directions while both manager ring ports are up. If such a return and a link-down report that is not stale arrive in one cycle, the report wins and the ring stays open. The secondary goes to Blocking in that cycle, and in the next cycle ports 0 and 1 are flushed, both drop windows open, the topology-change sequence steps, the state becomes closed, and the state-change interrupt cause is set. The topology change marked closed (not urgent) is sent R times, at once and then every S µs. The sequence of that round is kept as the round that last closed the ring, the closing round, which the stale check uses and every later test frame and topology change carries in bytes 22 and 23. The closing round is 0 from the enable until a round sets it. Three events set it: this closing, the return of a link-up round on a closed ring (below), and the end of the restart period (see Test rounds). The end of the loss state does not set it.

A link-up report reaching the manager makes the first round that the 140 µs spacing allows urgent. If the ring is closed, the return of that round in both directions sends a topology change marked closed with a new sequence, R times, and that round becomes the closing round, so the change releases the held ports whose noted test sequence is older.

A closed manager answers each report once. It ignores a link-up report whose bytes 16 and 17 (the test sequence noted at the return) are older than its closing round, while fewer than 16,384 rounds have started since the ring last closed, and asks for no round. The port of such a report is released by the closing round's topology change or by the test frames that carry it (see Clients). The repeats of a report that has been answered are ignored in this way. A report whose bytes 16 and 17 are not older than the closing round asks for an urgent round however many copies of it came before, because the closing round does not release its port. The origin, bytes 18 and 19 and the port in byte 20 are not compared. When the manager decides a topology change marked closed, from the open state or on a link-up round, it also withdraws the urgent round that link-up reports have asked for and that has not started. A port that this change does not release asks again with its next link-up report. Reports are counted as received whether or not they are ignored. An open manager and one in the loss state ask for an urgent round on every link-up report, whatever its sequence.

If the ring is open and that round ends with neither frame back while a ring port is known to be Disabled, the manager sends a release: a topology change marked open with flag bit 2, a new topology-change sequence in bytes 16 and 17 and the failed round's sequence in bytes 18 and 19, R times. A ring port is known to be Disabled when one of the manager's own ring ports is Disabled at the round's end, or when a link-down report that is not stale, does not carry flag bit 3, and whose bytes 16 and 17 are not older than the round's sequence has arrived since the round started. The round carries the locate flag, so the ends of a link that is still down answer it in time. A round that loses both frames without such an indication sends no release, because an outage that is already over may have caused the loss, and freeing the held ports would then close a loop. The held ports stay held until a later round closes the ring or fails with an indication. If the round returns in both directions, the ring closes as above.

This also holds for a link-up round that started while the ring was closed or in the loss state, when an indication opened the ring before the round ended. The round started after the reported port was noted and its frames pass a held port, so losing both while another port is known to be Disabled shows the break there, and holding the port would only cut off the switches behind it until a repeat of the report brings another round.

A manager that receives a test frame whose origin is not its station address counts it, sets ``RegRingStatus`` bit 2 and, if the bit was clear, the other-manager interrupt cause. While the bit is set its secondary is Blocking and the manager does not open. The bit clears once N × P µs pass without such a frame. A manager consumes every ring-control frame it receives. It flushes ports 0 and 1 on every topology change it receives.

Clients
~~~~~~~

A client keeps the latest test sequence and topology-change sequence it has seen, compared serially. The first test frame from another station that it receives after its enable sets both to the frame's own, whatever their values. Held ports note the two sequences again, and each link failure whose reports are still being repeated takes them too, in both cases with the test sequence one less, so that a round that closes the ring after that frame is newer than the note. That frame acts as no topology change, releases no port and leaves the client's ring state as it was. If its topology-change sequence differs from the client's, the client flushes ports 0 and 1 and opens the drop window of the other ring port, as for a topology change, so the switch's topology-change sequence never moves without a flush (see Drop windows). A client enabled on a running ring therefore follows the manager's sequences from its first test frame, and its reports are not taken as stale. On any later test frame from another station it takes the test sequence, and if the frame carries a topology-change sequence newer than the one seen, the frame acts as that topology change (it flushes, opens the drop window of the other ring port, and releases as a topology change would). A test frame marked closed (flag bit 0 clear) also releases every held port whose noted test sequence is older than the frame's closing round (bytes 22 and 23), or that has been held for 16,384 test rounds, whether or not the frame acts as a topology change. A port whose closing change was lost is then released by the next test round. On a topology change it flushes ports 0 and 1 and opens the drop window of the other ring port, whether or not the relay found room, and then:

* marked closed, with a closing round (bytes 22 and 23) newer than the test sequence noted for a held port, or once that port has been held for 16,384 test rounds: the port is released;
* marked with the release flag and bytes 18 and 19 newer than the test sequence noted for a held port, or marked with the release flag once that port has been held for 16,384 test rounds: the port is released;
* marked open with a sequence newer than the one noted at a link failure: that failure's link-down reports stop.

A held port counts the test rounds that the client sees from the moment its sequences were noted, that is the test frames from another station whose sequence is newer than the latest seen, and the count stops at 16,384. It starts again from 0 whenever the port's sequences are noted, at the return and on a test frame with the restart flag. A noted test sequence that old can compare either way, so from then on any release or closing frees the port.

When a ring port becomes Disabled, the client flushes ports 0 and 1, notes the topology-change sequence, and sends link-down reports on the other ring port, R times every S µs, until a topology change marked open with a newer sequence arrives. A port that fails again while the reports of its earlier failure are repeated replaces them with R reports of the new failure. A port that was held stops being held. A client that receives a link-down report from another station flushes ports 0 and 1.

A test frame from another station with the locate flag asks for failed links. A client that receives one on a ring port that is up, while its other ring port is Disabled, sends link-down reports for the Disabled port on the port the frame came in on, R times every S µs, with the frame's test and topology-change sequences, in place of any reports of that port still being repeated. It flushes nothing for them. They carry the sequence of a round that has not closed the ring, so the manager takes them as current, and they stop as other link-down reports do. A locate frame that arrives on the Disabled port itself is not answered, because its round can then pass the port once the port comes back and close the ring ahead of the answer. The frame's relay toward a Disabled port is discarded, so the round of an answered frame loses that direction and cannot close the ring.

Until a client has received its first test frame after the enable it does not know the manager's sequences. In that time a topology change releases no held port and stops no link-down reports, because the sequences they would be compared with are not known, and its link-down reports carry flag bit 3 and its sequences (0 after the enable), and the manager takes such a report as current, never as stale, except during its own restart (see Test rounds). The generator takes a copy with flag bit 3 only while its failed port is Disabled and no frame is arriving on it (a frame arrives from its first word reaching the core to its end). A copy that falls due while the port is not Disabled is dropped and not counted. A copy that waits while a frame arrives is taken after that frame's end: with the frame's sequences (the test sequence one less) and without the flag if it was the first test frame, and otherwise only if the port is still Disabled. A flagged copy whose port leaves Disabled before it is taken is dropped and not counted. The copy therefore leaves the other ring port ahead of every test frame that crosses the failed link after the failure, because such a frame arrives through that port and is relayed out of the other one, so it reaches the manager before the round of that frame can close the ring.

When a ring port leaves Disabled, the client holds it Blocking, notes the latest test and topology-change sequences, and sends link-up reports on both ring ports, at once and then every S µs for as long as the port is held. A held port also sends one at once when the other ring port becomes Disabled. A client ignores its own frames, which its classifier does not relay.

Drop windows
~~~~~~~~~~~~

Each ring port has a drop window. It opens when the engine sends a topology change on the port (from the moment a manager decides to open or close), and on a client when a topology change, or a test frame acting as one, is received on the other ring port. It stays open while a topology change or test frame is waiting in the port's ring-control queue or being sent, and W µs after the last of them, and then closes. Every test frame and topology change holds the window in this way, whether the manager made it or a client relays it (the generator and the relay mark it with the notify bit). The hold starts when the generator takes the frame or the relay queues it, and ends when its last byte has been handed to the MAC or it leaves the queue unsent. A manager also holds both windows while a topology change that it has decided waits for the generator. Link-down and link-up reports and frames from the CPU never hold a window. A hold keeps an open window open but never opens a closed one. Note that a W close to P or above it lets the test frames keep a window open from one round to the next, so W must be set well below P. A data frame received on the port whose reception overlaps the window (its end after the opening, and its SFD before the closing or while the window is still open) is dropped, not learned, and counted in ``RegRingCnt`` 14, because the neighbour may have started it before it purged. A data frame is also treated as received on a blocked port, and dropped and counted as blocked, when its port was not Forwarding at any moment between its first word reaching the core and its end, so a frame that started while a port was Blocking is not accepted when the port forwards before it ends. A frame's first word reaches the core less than 1 µs after its SFD at the pins.

A window does not close before the port's neighbour has shown that it took the change. Every switch shows its topology-change sequence (a client's latest seen, a manager's own) in the continuity frames it sends, and its sequence never moves without a flush. Whenever the engine flushes ports 0 and 1, each ring port whose link is up and whose RMII domain is out of reset sends a continuity frame at once, after the frame being handed over and ahead of any other frame from the queues except an urgent ring-control frame, in the same way as the first unflagged frame of a port that hears again (see Link continuity). The request is made once the flush applies to every queue, and the frame waits for every frame that the port took before the request, including one whose first word is still being read from the buffer, so it follows every data frame that the port took before the flush. An urgent frame offered while the continuity frame waits goes first, so an urgent frame still waits behind at most one continuity frame on each hop (see Urgent frames). A request while one is pending is merged, and the 10 µs count starts again after the frame. Each ring port keeps the topology-change sequence that its neighbour last showed, from every good continuity frame received on the port (bytes 16 and 17), every topology change (bytes 16 and 17) and every test frame (bytes 18 and 19), whatever the port's state. Each such frame replaces the value, whether it is newer or not. Reports do not count, because a neighbour relays them without acting on them. The value is unknown from the start of the engine until the first such frame.

When a window opens or is reopened for a topology change with sequence k, its port waits until the sequence that the neighbour last showed lies between k and the switch's own topology-change sequence, both included, compared serially. No neighbour can rightly show a sequence newer than the manager's own, so a value left from before a manager's restart does not end a wait, and a client whose neighbour has taken a newer change first waits until it takes that change itself. This applies on the manager to both ports at its decision and at every repeat, and on a client to the port opposite the one on which a topology change, a test frame acting as one, or a test frame that moved the client's sequence arrived, with k the frame's topology-change sequence. A ring port that starts to forward after a return (a client's held port released, a manager's returned mark cleared) opens its window and waits in the same way for the switch's current sequence. The wait holds the window as a busy hold does, so the window closes W µs after the wait and every other hold have ended. The wait ends early when the port becomes Disabled, when the engine is disabled, and on a client when it takes the sequences of a test frame with the restart flag. A port whose first copy of a change was lost therefore drops the neighbour's data frames until a repeat or a test frame reaches the neighbour and the neighbour's continuity frame comes back. Under full-size traffic the showing frame waits for at most one frame in progress at each end, so a window normally closes within about 130 µs plus W after a change.

Interrupts
~~~~~~~~~~

The ring engine sets the ring state cause when a manager opens or closes the ring, or a client holds or releases a port. It sets the test-loss cause when any of a manager's counts reaches N at the end of a round, and again only after all three counts have fallen below N. Entering the loss state sets it too. It sets the other-manager cause as described above.

Finer points
~~~~~~~~~~~~

* A ring port counts as up at the enable, so a port that is down then is taken as failing. A manager with a port down opens at once. A client flushes and reports it if its other port is up.
* A frame that falls due while none of its ports is up is dropped, not sent later. Repeats run every S µs from the moment the previous copy fell due, whenever the generator took it. A newer topology change replaces the copies of an older one that the engine has not yet offered to the generator. A copy already offered when the newer change is decided is still taken, sent and counted, ahead of the newer change.
* A test frame carries the ring state (flag bit 0) and the topology-change sequence of the moment the engine offers it to the generator, not those of its round's start. Topology changes are offered first, so a test frame that waits behind one carries the state that the change announces.
* A round's test frame that the engine has not offered to the generator by the end of its round is dropped and not counted. One that is offered but not yet taken then is still taken and counted as sent, but it does not count as sent for its round, which therefore counts no loss in its direction. If it comes back, it counts as late.
* A copy of a report or topology change that falls due while an identical copy still waits for the generator is queued behind it, not merged. Both are sent, one after the other, and each is counted in ``RegRingCnt`` when the generator takes it, so a link-down report sent R times counts R. Once none of a report's ports is up any more, the copies waiting behind the one offered to the generator are dropped and not counted, and the copy already offered is taken, dropped there and still counted as sent. For example, a held client port whose repeat falls due in the cycle its other ring port fails sends its link-up report twice in a row and counts two. At most four copies of one report or change wait at once (one offered to the generator and three behind it), and a copy that falls due beyond that is dropped uncounted. Ring-control queues drain within a few frame times, so the generator is never held back the 3 × S µs that this needs.
* A manager flushes ports 0 and 1 on every topology change it receives, its own returning ones included, and opens no drop window on receiving one. One of its own ports going down flushes only when that opens the ring.
* A test frame that acts as a topology change also stops link-down reports as a topology change marked open would, and it is not counted as a received topology change.
* A stale link-down report is counted both as received and as stale. A second return of one direction in a round counts as late. A direction counts as sent only if its port was up when the generator took the round's frame.
* ``RegRingStatus`` bits 4 and 5 show a manager's returned ports, and a client's held ports. A client's ring state reads open or closed from the flag of the newest topology change it has seen, closed after the enable.
* In the loss state, a link-up report's urgent round that returns in both directions ends the loss state and sends no topology change. A close is given up if a manager port goes down in the cycle between blocking the secondary and the close step.
* A held client port whose link fails stops being held, without an interrupt. A client sends link-down reports only if its other ring port is up when the port fails.
* The restart flag stays set while only one direction can be sent. Taking the sequences of a test frame with the restart flag does not by itself change a client's open or closed state, which changes only when the frame acts as a newer topology change.
* The count of rounds since the ring last closed includes every round, open or closed, and starts again whenever a round closes the ring or a link-up round returns on a closed ring.
* Another manager's test frames stop the manager from opening, but not from entering the loss state.
* The repeats of a link-down report go on while the other ring port is down, and the copies that fall due then are dropped.

Rules settled by review and by the protocol model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules below settle cases that a plain reading of the protocol leaves open, each found by working a failing case through it. The sections above implement them.

* Test frames that wait behind full-size data frames. After an interval in which a test frame was missed, the manager sends its next test pair as urgent frames, which abort the data frame in progress on every hop. Urgent pairs are sent no more often than once per 140 µs, so a 1522-byte frame can always pass between them. An urgent test frame that is not back within half the interval, or 60 µs if that is longer, counts as lost. The manager enters the loss state only when the miss count reaches the threshold and the last lost test frame was urgent.
* Late test frames. While the ring is open, only a test frame whose sequence number was issued after the opening can close it. An older test frame that arrives late is counted and ignored.
* Loss in one direction. When one direction's miss count reaches the threshold while the other direction's test frames keep returning, the manager keeps its secondary port Blocking, sets the one-way loss status and its interrupt, and waits until the faulty link has been disabled at both ends (reported by link-down frames or seen on its own ports). Only then is the secondary unblocked. The ring is closed again only when test frames return in both directions.
* A manager ring port that returns. A manager ring port that leaves Disabled (link up, or the end of an RMII reset) comes up Blocking. It goes to Forwarding only once the secondary port is Blocking, or once a test round sent after its return has failed to come back while another ring port is known to be Disabled, which shows that the ring is open there.
* Resent frames. A data frame aborted by an urgent frame is sent again from its head cell only after its port's state and flush epoch have been checked again, as at dequeue.

The Murphi model in ``model/`` found further cases, and the ring engine follows the rules adopted for them:

* The drop window of a port that sends a topology change opens when the manager decides the change (the moment it unblocks), not when the frame leaves, because an old copy can arrive in between.
* A relayed test frame replaces a test frame still waiting in the ring-control queue and goes to its tail, so a late test frame cannot shut out an urgent one. Of the two places in a ring-control queue, one is kept for a test frame, and a relayed frame of another type is dropped while another non-test frame waits. The repeats make up for it.
* A link-down report carries, in bytes 16 and 17, the last test sequence its sender had seen when the link failed. The manager ignores (and counts) a report older than the test round that last closed the ring, because that round crossed the reported link after the report was written.
* The manager closes the ring only while both of its ring ports are up. Closing needs a test round issued after the opening to return in both directions.
* A test frame whose topology-change sequence is newer than the one a client has seen acts at that client as the topology change itself: it flushes, and it opens the drop window on the port it is relayed through. Receiving a topology change opens the drop window on the other ring port whether or not its relay found room.
* Link-up reports go out on both ring ports, are sent again when the other ring port fails, and repeat at the repeat spacing while the port is held. Link-down reports repeat until a newer topology change marked open arrives.
* A link-up report to a closed manager triggers an urgent round, whose return closes the ring again with a new sequence. The release round after a link-up report to an open manager is urgent too, and the release goes out only if neither direction returned while a ring port is known to be Disabled. It is a topology change marked open that carries the failed round's sequence in bytes 18 and 19, and it frees the ports noted before that round.
* During one-way loss, both directions stopping on an urgent round turn it into loss in both directions.
* Sequence numbers compare serially, and no frame may live for half the sequence space.
* A test frame being handed to the MAC is cut short by a newer test frame queued behind it. An urgent test frame catches up with a late test frame of the round before, and if it arrived while that frame was being handed over it used to be dropped. Two such drops, one in each direction, end an urgent round with no frame back on an intact ring, which opens it into a loop, and one such drop does the same on a ring with a one-way fault not yet found. We keep the newer frame because test frames never overtake each other on one link, and the cut frame is late anyway.
* A closing releases a held port only when both frames of its closing round passed the client after the port came back, which a closing round newer than the port's noted test sequence shows. Every report of the port's failure carries a test sequence no newer than that note, so the manager takes it as stale from that closing on, and a report that arrives after its port was released never opens the ring. A closing round that is not newer (for example a round of which one frame passed the client before the failure and the other crossed the repaired link through the held port) leaves the port held, and a late report of the failure then opens the ring at that held port. The port's next link-up report asks for an urgent round, whose return closes the ring again and releases it.
* A data frame that a switch looked up before a topology change can still go all the way round. Examples are a frame sent through the secondary while the ring was open that keeps ahead of the secondary's closing change, which is not urgent and never overtakes the frame being sent, and a frame queued at a neighbour whose first copy of an opening change was lost. Such a frame is either purged by a flush or travels ahead of every frame by which a switch shows the change. It is dropped at the first switch that took the change before the frame arrived, because that switch took the change from its other port (or decided it), so the window of the arrival port still waits for the neighbour to show the change. Lost copies only make the waits longer, and a one-way fault ends them within about 30 µs, when the port becomes silent and later comes back Blocking. This is why a switch's topology-change sequence moves only with a flush and why its continuity frames carry it.
* A test frame sent before a manager was enabled again carries sequences that are newer than the restarted ones. If it reaches a client after a restart frame, it acts there as a newer topology change and releases a held port, so the engine holds an enabled manager until the ring has been quiet for the restart hold. A link-down report written before the restart is not stale for the same reason, and it opens a ring whose held ports were already released. The manager therefore takes link-down reports as stale from the enable until a round returns in both directions, except the answers to its locate rounds, and keeps that round as the round that last closed the ring. A client that is still repeating such a report takes the restart frame's sequences for it, with the test sequence one less, so the report stays stale after that round.
* A ring link that stops carrying frames without a link event is found by its two ends within 30 µs (see Link continuity), and the link comes back held. An outage shorter than that is not seen at its ends, and it can destroy the frames of any number of rounds, as can several such outages. The manager cannot tell that loss from a lasting break, and a ring opened on it would be a loop as soon as the outage ended. The manager therefore opens only at a ring port known to be Disabled. Test-frame loss leads to the loss state, whose locate flag asks the ends of a failed link to report it, and a release or a cleared return mark after a failed round needs the same indication. Whatever the outages, the ring is then either closed or open at a port that is Disabled or held, and never forwards all the way round.
* A client enabled on a running ring has no sequences until its first test frame, and a report it sent then with sequence 0 would be stale. Such a report carries flag bit 3 and is taken as current. The generator takes it only while its port is Disabled and no frame arrives there, so a test round that crosses the failed link later cannot close the ring before the report reaches the manager.
