// CPU transmit stream into the switch
//
// Beats pass straight through to the CPU source's writer, with the handshake wired across, while
// we count bytes and check tkeep and the length. A frame that breaks a rule still ends normally
// with an error status, so the writer frees its cells. A frame that runs past the tagged maximum is
// ended early at that beat and the rest of it is swallowed up to tlast, so it never needs more
// cells than a legal frame.
module lrs_cpu_tx
  import lrs_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              s_axis_tvalid_i,
    output logic              s_axis_tready_o,
    input  logic       [31:0] s_axis_tdata_i,
    input  logic       [ 3:0] s_axis_tkeep_i,
    input  logic              s_axis_tlast_i,
    input  logic       [ 7:0] s_axis_tuser_i,
    output logic              src_valid_o,
    input  logic              src_ready_i,
    output word_t             src_word_o,
    output rx_status_t        src_status_o,
    output src_ctrl_t         src_ctrl_o,
    output logic              tx_err_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned MinBytes = 14;
  localparam int unsigned MaxBytes = MaxWireBytes - FcsBytes;
  localparam int unsigned MaxTaggedBytes = MaxTaggedWireBytes - FcsBytes;
  localparam int unsigned TypeWord = 3;
  localparam logic [15:0] VlanTpidWire = 16'h0081;  // 0x81 then 0x00, byte 12 in bits [7:0]

  logic active_q;
  logic first_q, drop_q, vlan_q, keep_err_q, tx_err_q;
  frame_len_t len_q, len_next;
  logic [2:0] word_q;
  src_ctrl_t ctrl_q, ctrl_user, ctrl;

  logic beat, forward, end_frame, cut;
  logic last_keep_ok, keep_bad;
  logic [2:0] beat_bytes;
  logic vlan_tagged;
  logic runt, oversize;

  // handshake
  assign s_axis_tready_o = active_q && src_ready_i;
  assign beat = s_axis_tvalid_i && s_axis_tready_o;
  assign forward = beat && !drop_q;

  // tkeep and byte count
  assign last_keep_ok = (s_axis_tkeep_i == 4'b0001) || (s_axis_tkeep_i == 4'b0011) ||
      (s_axis_tkeep_i == 4'b0111) || (s_axis_tkeep_i == 4'b1111);
  assign keep_bad = s_axis_tlast_i ? !last_keep_ok : (s_axis_tkeep_i != 4'b1111);

  always_comb begin
    if (!s_axis_tlast_i || s_axis_tkeep_i[3]) begin
      beat_bytes = 3'd4;
    end else if (s_axis_tkeep_i[2]) begin
      beat_bytes = 3'd3;
    end else if (s_axis_tkeep_i[1]) begin
      beat_bytes = 3'd2;
    end else begin
      beat_bytes = 3'd1;
    end
  end

  assign len_next = len_q + frame_len_t'(beat_bytes);

  // length rules
  assign vlan_tagged = vlan_q ||
      (word_q == 3'(TypeWord) && s_axis_tdata_i[15:0] == VlanTpidWire && beat_bytes >= 3'd2);
  assign cut = !s_axis_tlast_i && len_next > frame_len_t'(MaxTaggedBytes);
  assign end_frame = s_axis_tlast_i || cut;
  assign runt = len_next < frame_len_t'(MinBytes);
  assign oversize = cut || len_next > (vlan_tagged ? frame_len_t'(MaxTaggedBytes) :
                                                 frame_len_t'(MaxBytes));

  // frame state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      first_q <= 1'b1;
      drop_q <= 1'b0;
      vlan_q <= 1'b0;
      keep_err_q <= 1'b0;
      len_q <= '0;
      word_q <= '0;
      ctrl_q <= '0;
      tx_err_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      tx_err_q <= 1'b0;

      if (beat && drop_q) begin
        drop_q  <= !s_axis_tlast_i;
        first_q <= s_axis_tlast_i;
      end

      if (forward) begin
        if (first_q) begin
          ctrl_q <= ctrl_user;
        end
        if (end_frame) begin
          first_q <= s_axis_tlast_i;
          drop_q <= !s_axis_tlast_i;
          vlan_q <= 1'b0;
          keep_err_q <= 1'b0;
          len_q <= '0;
          word_q <= '0;
          tx_err_q <= keep_err_q || keep_bad || runt || oversize;
        end else begin
          first_q <= 1'b0;
          vlan_q <= vlan_tagged;
          keep_err_q <= keep_err_q || keep_bad;
          len_q <= len_next;
          if (word_q != '1) begin
            word_q <= word_q + 1'b1;
          end
        end
      end
    end
  end

  // control from tuser
  assign ctrl_user = '{
          directed: s_axis_tuser_i[0],
          mask: s_axis_tuser_i[5:1],
          queue: queue_id_e'({1'b0, s_axis_tuser_i[7:6]}),
          tstamp: 1'b0,
          urgent: 1'b0,
          notify: 1'b0
      };
  assign ctrl = first_q ? ctrl_user : ctrl_q;

  // source stream
  assign src_valid_o = active_q && s_axis_tvalid_i && !drop_q;
  assign src_word_o = '{data: s_axis_tdata_i, bytes: 2'(beat_bytes - 3'd1), last: end_frame};
  assign src_ctrl_o = ctrl;
  assign src_status_o = '{
          err: '{
              fcs: 1'b0,
              align: keep_err_q || keep_bad,
              runt: runt,
              oversize: oversize,
              rx_er: 1'b0,
              aborted: 1'b0,
              overflow: 1'b0
          },
          len: len_next,
          tstamp: '0
      };
  assign tx_err_o = tx_err_q;

  // checks
  `LRS_ASSERT(SrcHeld, src_valid_o && !src_ready_i |=> src_valid_o && $stable(src_word_o), clk_i,
              rst_ni)
  `LRS_ASSERT(ShortFrames, forward && end_frame |-> len_next <= frame_len_t'(MaxTaggedBytes + 2),
              clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(HandshakeKnown, {s_axis_tvalid_i, src_ready_i}, clk_i, rst_ni)

endmodule
