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
     - Port n goes to the Disabled state as if its link had failed. ``rmii_tx_en_o[n]`` is low. A frame of which at least one word had reached the core is ended there with the aborted status, so its cells are freed and it is counted as aborted. A frame cut before its first word reached the core leaves no trace and is not counted. A frame that was being sent is cut at the pins and the rest of it is dropped, so no part of it is sent later. Frames queued for the port are discarded at dequeue. After the release the receiver waits for ``rmii_crs_dv_i`` to go low before it looks for the next frame. The other ports keep running.
   * - ``rst_ni``
     - All core state returns to its reset value: registers, counters, FDB (all entries invalid), queues and free list (all 512 cells free). The RMII halves are held idle: ``rmii_tx_en_o`` is low, and the receiver discards until the first frame whose carrier starts after the core is out of reset. A frame in transmission when the core reset arrives is ended at once with the complemented FCS, so the link partner drops it as aborted.

After any reset ends, the first APB access is served normally, and the first ``s_axis`` beat is accepted once ``s_axis_tready_o`` is high. After an RMII reset the receiver waits until ``rmii_crs_dv_i`` has been low on two consecutive reference clocks (the end of a carrier) before it looks for a frame, so a frame whose carrier is first sampled high at one of the first four rising reference clock edges after ``rmii_rst_ni`` rises is dropped without being counted, while a frame whose carrier is first sampled high at the fifth edge or later is received. The reset synchronizer takes two of those edges and the wait for a low carrier the other two. After a core reset the receiver takes the first frame whose carrier starts after the core is out of reset.

RMII
----

Every RMII signal is sampled and driven on the rising edge of the port's reference clock. Bit 0 of a dibit is the earlier bit on the wire and bytes go least significant bit first. A received frame begins at the SFD (dibits 01, 01, 01, 11) after preamble dibits 01. After SFD the receiver tracks the nibble phase. Following the RMII rule for loss of carrier, ``rmii_crs_dv_i`` may be low on the first dibit and high on the second dibit of each remaining nibble, so the frame ends only when ``rmii_crs_dv_i`` is low on the second dibit of a nibble. ``rmii_rx_er_i`` high on any dibit of a frame marks the frame.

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

Bits after the last whole byte are discarded, so a frame with trailing bits and a correct FCS is good. An RMII PHY delivers whole nibbles, so a lone dibit at the end of a frame is taken as noise: it is discarded and does not make an alignment error.

Timestamps
----------

The core keeps a free-running 32-bit count of core cycles (the time base). Each MAC captures it at the SFD of every received and every transmitted frame. A capture stands for the moment the last SFD dibit is sampled at (receive) or driven onto (transmit) the RMII pins, so the MAC subtracts its own synchronizer delay. Each capture is within one count of that moment, so the difference of two captures is within two core cycles.

A frame handed to a MAC with its timestamp flag set has bytes 24 to 27 replaced by the transmit timestamp, most significant byte first, before the FCS is computed. The ring engine's test frames use this.

Forwarding
----------

Port states
~~~~~~~~~~~

Each port is Disabled, Blocking or Forwarding. Ports 0 to 3 are Disabled while ``phy_link_i`` is low or the port's RMII domain is in reset. Otherwise a port takes the state written in ``RegPortState`` (or, for ports 0 and 1 with the ring engine enabled, the state the ring engine sets). Blocking passes ring-control frames only, in both directions.

Data frames
~~~~~~~~~~~

A frame is classified when its first 16 bytes have arrived and forwarded when it has ended. A data frame received on a port that is not Forwarding is dropped and counted in that port's blocked counter. It is not learned. For any other good data frame the source address is learned on the receiving port (unless it is a group address), and the destination mask is built from the lookup of the destination address.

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
     - Type in bits [3:0]: 1 test, 2 topology change, 3 link down, 4 link up
   * - 15
     - Flags, bit 0 set when the ring is open (manager state, or the change announced)
   * - 16 to 17
     - Sequence number
   * - 18 to 19
     - Last topology-change sequence
   * - 20
     - Port concerned
   * - 24 to 27
     - Transmit timestamp, written by the sending MAC
   * - others
     - Zero

On a client (``CtrlRingManager`` clear), a good ring-control frame received on port 0 or 1 whose origin is not the station address is sent on the other ring port's ring-control queue, whatever that port's state (short of Disabled). A manager relays none. Ring-control frames received on ports 2, 3 or 4 are dropped.

CPU port
--------

The CPU sends frames on ``s_axis`` without FCS, one beat per 32-bit word, with ``s_axis_tlast_i`` on the last beat. ``s_axis_tkeep_i`` must be 0xF on every beat but the last, where it is 0x1, 0x3, 0x7 or 0xF. ``s_axis_tuser_i`` is sampled on the first beat. A frame of 14 to 1514 bytes (1518 when bytes 12 and 13 are 0x8100) is switched like a received frame, and the transmitting MAC pads it and adds the FCS. A frame that breaks a length or keep rule is dropped and counted in ``RegCntCpuTxErr``. ``s_axis_tready_o`` is low while the switch cannot take a beat, and always while the core is in reset.

Frames for port 4 are written into the CPU receive ring, a 16 KiB memory of its own divided into 64 pages of 256 bytes, and streamed from there on ``m_axis``. This follows the paged receive ring of the legacy adapter (the register description "Internal adapter registers", paragraphs on PSTART, PSTOP, BNRY and CURR). The ring uses pages ``RegRxStart`` to ``RegRxStop`` - 1, and the page after the last one is ``RegRxStart``. A frame of L bytes (without FCS) takes P = ceil((L + 4) / 256) pages, starting at page ``RegRxCurrent``. Its first word is a header: bits [7:0] status (bit 0 set, bit 5 set for a group destination address), bits [15:8] the page after the frame, bits [31:16] L. The frame's bytes follow from the second word on.

A frame is stored only if its P pages are free, that is P is at most the ring's pages minus ``RegRxUsed``. A frame that does not fit is dropped whole, sets the overflow interrupt cause and is counted in ``RegCntCpuRxOverflow``. A frame that exactly fills the free pages is stored. When a frame has been written, ``RegRxCurrent`` moves to the page after it and ``RegRxUsed`` grows by P, and one cycle later the frame-stored cause is set.

The ring streams stored frames in order on ``m_axis``: the header as the first beat, then the frame's bytes, with ``m_axis_tkeep_o`` marking the valid bytes of the last beat and ``m_axis_tlast_o`` on it. When the last beat has been taken, ``RegRxBoundary`` moves to the frame's next page and ``RegRxUsed`` falls by P. A CPU that holds ``m_axis_tready_i`` low therefore fills the ring, and further frames for it are dropped as overflow. The shared buffer never waits for the CPU.

``RegRxCtrl`` bit 0 starts and stops the ring. Starting it (writing 1 while it is stopped) empties it: ``RegRxBoundary`` is set to ``RegRxCurrent`` and ``RegRxUsed`` to 0. While it is stopped, frames for port 4 are dropped and counted in ``RegCntCpuRxDrop``, a frame already being written is completed, and a frame already being streamed is streamed to its end. ``RegRxStart``, ``RegRxStop`` and ``RegRxCurrent`` can be written only while the ring is stopped. A write to any of them while it runs ends with PSLVERR and changes nothing. A ring whose stop page is not above its start page stores nothing, and every frame for it counts as overflow.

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

Ports 0 and 1 have a ring-control queue and four data queues. Ports 2 to 4 have four data queues. At enqueue, each destination accepts a data frame only if the queue's depth in cells plus the frame's cells stays within the queue's threshold register. A ring-control queue holds at most two frames, of which at most one is a test frame. A refused destination is dropped and counted in that port's tail-drop counter, while the other destinations still get the frame.

Each port sends by strict priority: the ring-control queue, then data queues 3, 2, 1 and 0. Frames from one ingress port that go to one egress queue leave in the order they arrived. Nothing else about order is promised.

At dequeue, a data frame is discarded instead of sent when its port is not Forwarding, or when the port has been flushed since the lookup that chose the frame's destinations. A ring-control frame is discarded when its port is Disabled. Discards are counted in the port's discard counter, and a port keeps draining discarded frames so that a dead port never holds cells.

Each egress unit sees every flush of its port as a step of the port's epoch, and marks every data frame then in its queues as stale, so a flush purges them however many flushes follow. A frame whose lookup came before a flush but whose enqueue comes after it is caught by the epoch its queue entry carries, which is exact while fewer than 16 flushes of the port fall between the frame's lookup and its enqueue. The enqueue normally follows the lookup within about ten cycles and 16 register flushes take at least 32, but no hardware bound enforces it.

Forwarding database
-------------------

The table has 2,048 entries in 512 sets of four ways. The set of an address is ``lrs_pkg::fdb_hash``, the XOR of the address's 9-bit slices (bits [8:0], [17:9], [26:18], [35:27], [44:36] and [47:45]). An entry is live if it is valid and either static or learned in its port's current flush epoch.

Learning puts the source address into the way that already holds it, live or not, unless that entry is static. Otherwise it takes the lowest free way (invalid, or dynamic and not live). With no free way the learn is refused and ``RegCntLearnFull`` counts it. An address is never held in two ways.

Software commands (``RegFdbCmd``) read, add or delete one entry by address. Add writes the given port and static bit into the way that holds the address or the lowest free way, and fails with result FULL if there is none. Delete invalidates the entry, and read and delete report NOT_FOUND when the address is absent.

A flush of a port mask (``RegFdbFlush``, or the ring engine) steps the flush epoch of each port in the mask. Every dynamic entry of those ports is dead for every lookup compared after the flush cycle, well within the 16-cycle bound. Every flush steps the epoch, so every flush also purges the frames queued for those ports (see Buffer and queues). A background scrub reads sets 0 to 511 in order and invalidates every dead dynamic way of a set in one write. It runs while any port has retired epochs that can still be in the table.

A port may have at most 15 retired epochs in the table. The flush that would retire a 16th puts the port into the all-dead state instead: all its dynamic entries are dead, its learns are refused (not counted as full), and a software add of a dynamic entry for it returns FULL. The state ends at the end of the first complete scrub pass that started after the port's latest flush, so a flush during the state restarts the wait.

Every request goes through one in-order pipeline and gets exactly one response, 4 cycles after it is accepted when nothing stalls. After a core reset the table is cleared in 512 cycles, during which no request is accepted. A lookup whose destination and source hash to different sets reads both sets back to back, and both are judged with the epochs of the lookup, so a learn that crosses a flush writes an epoch that is already dead. A learn that would change nothing writes nothing.

Dynamic entries age. ``RegFdbAgePeriod`` holds the aging period in milliseconds, and 0 turns aging off. At the start of every period the scrub walks all 512 sets once: a live dynamic entry whose age bit is set has it cleared, and one whose age bit is already clear is removed. Every learn of the address, and every software add, sets the age bit again. An idle dynamic entry is therefore removed between one and two periods after its last learn, give or take the time a pass takes (515 cycles on an idle table, up to about 9,200 cycles under full load). A new period value takes effect at the first millisecond at which the running count reaches it, and writing 0 also drops a pass that is due but not started. Static entries never age and are never flushed.

Software commands behave as follows. READ returns a live entry with result OK, else NOT_FOUND. ADD writes the port, static bit, the port's current epoch and the age bit, and returns the entry it wrote. DELETE invalidates the address whatever its state and returns OK if the entry was live, else NOT_FOUND. The entry in the result is zero unless the result is OK.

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
     - A lookup compared 16 or more cycles after the flush sees the flushed entries dead. The queue entry keeps the epoch seen by the lookup, so a frame looked up before the flush is discarded at dequeue.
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

APB4 access has no wait states: ``pready_o`` is high in every access phase, except while the core is in reset and just after it. The reset is released through a two-stage synchronizer, so an access that starts in the first cycle after ``rst_ni`` rises waits at most two cycles. An access ends with ``pslverr_o`` high, writes nothing and reads zero when its address is not in the table, when it writes a read-only register (``RegId``, ``RegVersion``, ``RegPortStatus``, ``RegFreeCells``, ``RegRxBoundary``, ``RegRxUsed`` and the ring-control queue thresholds) or when it reads ``RegFdbFlush``. Byte strobes apply to writable registers, and a write with no strobe set does nothing. ``RegFdbCmd``, ``RegFdbFlush`` and ``RegFdbEntry`` act only when ``pstrb_i[0]`` is set.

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
     - Version
   * - 0x008
     - ``RegCtrl``
     - RW
     - 0x0000_0001
     - [0] CPU receives broadcast, [1] CPU promiscuous, [2] ring manager role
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
     - [2:0] port, [3] static, [7:4] epoch (RO), [8] age (RO), [9] valid (RO). A read command loads every field with the entry found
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
     - [9:0] tail-drop threshold in cells of queue q of port n (q = 4 is the ring-control queue, read only)
   * - 0x200 + 0x40 n + 4 k
     - ``RegMacCnt`` n, k
     - RC
     - 0
     - MAC counter k of port n, in this order: received frames, received bytes, sent frames, sent bytes, FCS, alignment, runt, oversize, RX_ER, aborted, FIFO overflow, underrun

RC registers are counters. They saturate at 0xFFFF_FFFF, and a write of any value clears them. Byte counters count the bytes from the destination address up to but not including the FCS, padding included on transmit.

Ring protocol
-------------

The ring engine runs the ring protocol on ports 0 and 1 as manager or client. The rules below settle cases that a plain reading of the protocol leaves open, each found by working a failing case through it.

* Test frames that wait behind full-size data frames. After an interval in which a test frame was missed, the manager sends its next test pair as urgent frames, which abort the data frame in progress on every hop. Urgent pairs are sent no more often than once per 130 µs, so a 1522-byte frame can always pass between them. An urgent test frame that is not back within half the interval counts as lost. The ring is declared open on test-frame loss only when the miss count reaches the threshold and the last lost test frame was urgent.
* Late test frames. While the ring is open, only a test frame whose sequence number was issued after the opening can close it. An older test frame that arrives late is counted and ignored.
* Loss in one direction. When one direction's miss count reaches the threshold while the other direction's test frames keep returning, the manager keeps its secondary port Blocking, sets the one-way loss status and its interrupt, and waits until the faulty link has been disabled at both ends (reported by link-down frames or seen on its own ports). Only then is the secondary unblocked. The ring is closed again only when test frames return in both directions.
* A manager ring port that returns. A manager ring port that leaves Disabled (link up, or the end of an RMII reset) comes up Blocking. It goes to Forwarding only once the secondary port is Blocking, or once a test round sent after its return has failed to come back, which shows that the ring is open elsewhere.
* Resent frames. A data frame aborted by an urgent frame is sent again from its head cell only after its port's state and flush epoch have been checked again, as at dequeue.

The Murphi model in ``model/`` found further cases, and the ring engine follows the rules adopted for them:

* The drop window of a port that sends a topology change opens when the manager decides the change (the moment it unblocks), not when the frame leaves, because an old copy can arrive in between.
* A relayed test frame replaces a test frame still waiting in the ring-control queue and goes to its tail, so a late test frame cannot shut out an urgent one. Of the two places in a ring-control queue, one is kept for a test frame, and a relayed frame of another type is dropped while another non-test frame waits. The repeats make up for it.
* A link-down report carries, in bytes 16 and 17, the last test sequence its sender had seen when the link failed. The manager ignores (and counts) a report older than the test round that last closed the ring, because that round crossed the reported link after the report was written.
* The manager closes the ring only while both of its ring ports are up. Closing needs a test round issued after the opening to return in both directions.
* A test frame whose topology-change sequence is newer than the one a client has seen acts at that client as the topology change itself: it flushes, and it opens the drop window on the port it is relayed through. Receiving a topology change opens the drop window on the other ring port whether or not its relay found room.
* Link-up reports go out on both ring ports, are sent again when the other ring port fails, and repeat at the repeat spacing while the port is held. Link-down reports repeat until a newer topology change marked open arrives.
* A link-up report to a closed manager triggers an urgent round, whose return closes the ring again with a new sequence. The release round after a link-up report to an open manager is urgent too, and the release goes out only if neither direction returned. It is a topology change marked open that carries the failed round's sequence in bytes 18 and 19, and it frees the ports noted before that round.
* During one-way loss the ring also opens when both directions stop on an urgent round.
* Sequence numbers compare serially, and no frame may live for half the sequence space.

