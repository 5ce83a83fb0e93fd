// Models of the switch's surroundings: PHYs, cables, APB and AXI4-Stream
package lrs_bfm_pkg;

  // Delays computed from clock offsets are never zero
  /* verilator lint_off ZERODLY */

  timeunit 1ns; timeprecision 1ps;

  import lrs_tb_pkg::*;

  // PHY bound to its pins. The engine itself runs from the interface.
  class lrs_rmii_phy extends lrs_phy_core;
    virtual lrs_rmii_if vif;

    function new(string name, virtual lrs_rmii_if vif, real ppm = 0.0);
      super.new(name, ppm);
      this.vif = vif;
    endfunction

    // Starts the reference clock and the engines
    function void start();
      vif.core = this;
    endfunction

    task wait_idle();
      while (!idle()) @(posedge vif.ref_clk);
    endtask
  endclass

  typedef class lrs_cable;

  // One end of a cable, fed by its PHY at each SFD
  class lrs_cable_end extends lrs_frame_sink;
    lrs_cable cable;
    int       direction;

    function new(lrs_cable cable, int direction);
      this.cable = cable;
      this.direction = direction;
    endfunction

    virtual function void put(lrs_frame frame);
      cable.carry(direction, frame);
    endfunction
  endclass

  class lrs_bit_flip;
    int direction;
    int frame_number;
    int bit_index;
  endclass

  // Cable between two PHYs. Direction 0 carries what the switch sends into
  // side 0 over to side 1, direction 1 the reverse. A frame starts at the far
  // PHY once the cable delay has passed after its SFD, so its SFD reaches the
  // far switch about 32 reference clocks plus the delay after it left.
  class lrs_cable;
    string       name;
    lrs_rmii_phy side[2];
    realtime     delay = 50.0;
    bit          broken[2];
    int          carried[2];
    int          lost[2];
    int          frame_count[2];
    lrs_bit_flip flip_requests[$];

    function new(string name, lrs_rmii_phy side0, lrs_rmii_phy side1, realtime delay = 50.0);
      lrs_cable_end end0;
      lrs_cable_end end1;
      this.name = name;
      this.delay = delay;
      side[0] = side0;
      side[1] = side1;
      end0 = new(this, 0);
      end1 = new(this, 1);
      side0.stream_taps.push_back(end0);
      side1.stream_taps.push_back(end1);
    endfunction

    function void carry(int direction, lrs_frame frame);
      lrs_frame relay;
      if (broken[direction]) begin
        lost[direction]++;
        frame_count[direction]++;
        return;
      end
      relay = new();
      relay.feed = frame;
      relay.source = name;
      foreach (flip_requests[i]) begin
        lrs_bit_flip flip = flip_requests[i];
        if (flip.direction == direction && flip.frame_number == frame_count[direction]) begin
          if (relay.flips.exists(flip.bit_index / 8))
            relay.flips[flip.bit_index/8] ^= 8'(1 << (flip.bit_index % 8));
          else relay.flips[flip.bit_index/8] = 8'(1 << (flip.bit_index % 8));
          relay.corrupted = 1;
        end
      end
      frame_count[direction]++;
      carried[direction]++;
      relay.not_before = $realtime + delay;
      side[1-direction].put(relay);
    endfunction

    // Break one direction or both. Frames on the wire are cut short and later
    // ones are lost. Each side's link drops after its delay; a negative delay
    // leaves that side's link up.
    task cut(realtime link_delay0 = 1000.0, realtime link_delay1 = 1000.0, int direction = 2);
      for (int d = 0; d < 2; d++) begin
        if (direction != 2 && direction != d) continue;
        broken[d] = 1;
        foreach (side[1-d].pending[i]) if (side[1-d].pending[i].source == name)
          side[1-d].pending[i].cut = 1;
        if (side[1-d].current != null && side[1-d].current.source == name)
          side[1-d].current.cut = 1;
      end
      fork
        if (link_delay0 >= 0) begin
          #(link_delay0);
          side[0].set_link(0);
        end
        if (link_delay1 >= 0) begin
          #(link_delay1);
          side[1].set_link(0);
        end
      join_none
    endtask

    task restore(realtime link_delay = 1000.0);
      broken[0] = 0;
      broken[1] = 0;
      fork
        begin
          #(link_delay);
          side[0].set_link(1);
          side[1].set_link(1);
        end
      join_none
    endtask

    // Down for down_time, then up again. Returns once both link pins are up,
    // which is one reference clock after the link delay.
    task flap(realtime down_time, realtime link_delay = 1000.0);
      cut(link_delay, link_delay);
      #(down_time);
      restore(link_delay);
      #(link_delay + 2.0 * side[0].period());
    endtask

    // Flip bit_index (byte * 8 + bit, bit 0 first on the wire) of the frame
    // that is frame_offset frames ahead in one direction (2 for both)
    function void flip_bit(int direction, int frame_offset, int bit_index);
      for (int d = 0; d < 2; d++) begin
        lrs_bit_flip flip;
        if (direction != 2 && direction != d) continue;
        flip = new();
        flip.direction = d;
        flip.frame_number = frame_count[d] + frame_offset;
        flip.bit_index = bit_index;
        flip_requests.push_back(flip);
      end
    endfunction

    // Random flips in the first 60 bytes of the next frames
    function void corrupt_next(int direction, int frames = 1, int bits = 1);
      for (int f = 0; f < frames; f++)
        for (int b = 0; b < bits; b++) flip_bit(direction, f, $urandom_range(60 * 8 - 1));
    endfunction
  endclass

  // APB4 master

  class lrs_apb_master;
    string             name;
    virtual lrs_apb_if vif;
    int                timeout_cycles = 64;
    bit                timeout_is_error = 1;
    bit                timed_out;

    function new(string name, virtual lrs_apb_if vif);
      this.name = name;
      this.vif = vif;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    task access(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output bit slverr);
      int cycles = 0;
      timed_out = 0;
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : '0;
      vif.pstrb <= write ? strb : '0;
      vif.pprot <= '0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        cycles++;
      end while (vif.pready !== 1'b1 && cycles < timeout_cycles);
      if (vif.pready !== 1'b1) begin
        timed_out = 1;
        if (timeout_is_error)
          tb_error($sformatf("%s: no PREADY within %0d cycles at 0x%03h", name, cycles, addr));
        rdata = 'x;
        slverr = 1'b1;
      end else begin
        rdata = vif.prdata;
        slverr = vif.pslverr;
      end
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
    endtask

    task write(logic [11:0] addr, logic [31:0] data, output bit slverr, input logic [3:0] strb = 4'hF);
      logic [31:0] unused;
      access(1'b1, addr, data, strb, unused, slverr);
    endtask

    task read(logic [11:0] addr, output logic [31:0] data, output bit slverr);
      access(1'b0, addr, '0, 4'h0, data, slverr);
    endtask

    // Write that must succeed
    task write_ok(logic [11:0] addr, logic [31:0] data);
      bit slverr;
      write(addr, data, slverr);
      if (slverr) tb_error($sformatf("%s: PSLVERR on write of 0x%03h", name, addr));
    endtask

    task read_ok(logic [11:0] addr, output logic [31:0] data);
      bit slverr;
      read(addr, data, slverr);
      if (slverr) tb_error($sformatf("%s: PSLVERR on read of 0x%03h", name, addr));
    endtask
  endclass

  // AXI4-Stream master toward s_axis

  class lrs_axis_master;
    string              name;
    virtual lrs_axis_if vif;
    int                            idle_percent = 20;
    int                            max_idle = 3;
    int                            frames_sent;

    function new(string name, virtual lrs_axis_if vif);
      this.name = name;
      this.vif = vif;
      vif.tvalid = 1'b0;
      vif.tdata = '0;
      vif.tkeep = '0;
      vif.tlast = 1'b0;
      vif.tuser = '0;
    endfunction

    // Beats as given, TLAST on the last one, TUSER on every beat
    task send_beats(logic [31:0] words[$], logic [3:0] keeps[$], logic [7:0] tuser);
      @(posedge vif.clk);
      foreach (words[i]) begin
        if ($urandom_range(99) < idle_percent) begin
          vif.tvalid <= 1'b0;
          repeat ($urandom_range(max_idle, 1)) @(posedge vif.clk);
        end
        vif.tvalid <= 1'b1;
        vif.tdata <= words[i];
        vif.tkeep <= keeps[i];
        vif.tlast <= (i == words.size() - 1);
        vif.tuser <= tuser;
        do @(posedge vif.clk); while (vif.tready !== 1'b1);
      end
      vif.tvalid <= 1'b0;
      vif.tlast <= 1'b0;
      frames_sent++;
    endtask

    // A frame without FCS, packed four bytes a beat
    task send(byte_q_t data, logic [7:0] tuser = '0);
      logic [31:0] words[$];
      logic [3:0] keeps[$];
      for (int i = 0; i < data.size(); i += 4) begin
        logic [31:0] word = '0;
        logic [3:0] keep = '0;
        for (int k = 0; k < 4 && i + k < data.size(); k++) begin
          word[8*k+:8] = data[i+k];
          keep[k] = 1'b1;
        end
        words.push_back(word);
        keeps.push_back(keep);
      end
      send_beats(words, keeps, tuser);
    endtask
  endclass

endpackage
