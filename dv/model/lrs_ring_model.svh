// Four switches in a ring, S(n).p1 cabled to S(n+1).p0, end stations on ports 2 and 3

typedef struct {
  int switch_id;
  int port;
  int hops;
} ring_hop_t;

class lrs_delivery;
  int     switch_id;
  int     port;  // 2 or 3 for a station, 4 for the CPU
  int     ingress;  // receiving port on that switch
  bytes_t data;
endclass

class lrs_ring_model;
  localparam int NumSwitches = 4;
  localparam int MaxHops = 16;

  lrs_switch_model sw[NumSwitches];
  bit cable_up[NumSwitches];  // cable from S(n).p1 to S(n+1).p0
  // frames still to be damaged on a cable, direction 0 leaving S(n).p1, 1 leaving S(n+1).p0
  int corrupt_next[NumSwitches][2];

  function new();
    for (int s = 0; s < NumSwitches; s++) begin
      sw[s] = new($sformatf("S%0d", s));
      cable_up[s] = 1;
    end
  endfunction

  // far end of a ring port
  function void neighbour(int s, int port, output int far_switch, output int far_port);
    if (port == 1) begin
      far_switch = (s + 1) % NumSwitches;
      far_port = 0;
    end else begin
      far_switch = (s + NumSwitches - 1) % NumSwitches;
      far_port = 1;
    end
  endfunction

  // Ring port states the engines set, for a ring whose outcome the test has waited for. S0 is
  // the manager, and its secondary blocks only while the ring is closed.
  function void engine_ports(bit closed, int manager = 0);
    for (int s = 0; s < NumSwitches; s++) begin
      sw[s].ring_ports(PORT_FORWARDING, PORT_FORWARDING);
      if (s == manager && closed)
        sw[s].ring_port_state[1-sw[s].primary_port()] = PORT_BLOCKING;
    end
  endfunction

  // Ends of cable k that the engines find silent: Disabled while the links stay up
  function void set_silent(int k, bit near_end, bit far_end);
    sw[k].ring_silent[1] = near_end;
    sw[(k+1)%NumSwitches].ring_silent[0] = far_end;
  endfunction

  // Every topology change flushes ports 0 and 1 of every switch it reaches
  function void flush_ring_ports();
    for (int s = 0; s < NumSwitches; s++) sw[s].flush(5'b00011);
  endfunction

  // A cable that carries nothing, with the link indication of its two ends
  function void set_cable(int k, bit up, bit links_up);
    cable_up[k] = up;
    sw[k].link_up[1] = links_up;
    sw[(k+1)%NumSwitches].link_up[0] = links_up;
    // a link that goes down ends the silence of its port
    if (!links_up) set_silent(k, 0, 0);
  endfunction

  // Frames entering switch s on port src (from a station, or 4 for its CPU), followed hop by
  // hop. Each hop is taken in turn, which matches the design only when the FDB does not change
  // between the hops of concurrent frames, so random traffic learns its addresses first.
  function void inject(int s, int src, bytes_t data, ref lrs_delivery out[$],
                       input bit [7:0] tuser = '0);
    ring_hop_t pending[$];
    pending.push_back('{switch_id: s, port: src, hops: 0});
    while (pending.size() != 0) begin
      ring_hop_t hop = pending.pop_front();
      lrs_decision dec;
      if (hop.hops > MaxHops) begin
        $error("ring model: frame still circulating after %0d hops", MaxHops);
        return;
      end
      if (hop.port == CpuPort) dec = sw[hop.switch_id].cpu_send(data, tuser);
      else dec = sw[hop.switch_id].receive(hop.port, data);
      for (int p = 0; p < NumPorts; p++) begin
        if (!dec.mask[p]) continue;
        if (p < NumRingPorts) begin
          int far_switch, far_port;
          int cable = (p == 1) ? hop.switch_id : (hop.switch_id + NumSwitches - 1) % NumSwitches;
          if (!cable_up[cable]) continue;
          neighbour(hop.switch_id, p, far_switch, far_port);
          if (corrupt_next[cable][p == 1 ? 0 : 1] > 0) begin
            corrupt_next[cable][p == 1 ? 0 : 1]--;
            void'(sw[far_switch].mac_receive(far_port, data.size() + FcsBytes, is_tagged(data),
                                             '{rx_er: 0, bad_fcs: 1, abort_fcs: 0,
                                               trailing_bits: 0}));
            continue;
          end
          pending.push_back('{switch_id: far_switch, port: far_port, hops: hop.hops + 1});
        end else begin
          lrs_delivery delivery = new();
          delivery.switch_id = hop.switch_id;
          delivery.port = p;
          delivery.ingress = hop.port;
          delivery.data = data;
          out.push_back(delivery);
        end
      end
      // later hops receive the frame as padded by the transmitting MAC
      while (data.size() < MinTxBytes) data.push_back(8'h00);
    end
  endfunction

endclass
