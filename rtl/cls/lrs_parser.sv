// Header parser for one ingress source
//
// We snoop the source's accepted words and keep the addresses, the VLAN tag, the multicast bin and
// the ring-control fields of the current frame. The class is known after the fourth word, or at the
// last word of a shorter frame, and everything stays put until the classifier takes the frame's
// record, because the writer holds back the next frame until then.
module lrs_parser
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
#(
    parameter bit RingFields = 1'b1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  mac_addr_t           ring_group_i,
    input  logic         [15:0] ring_etype_i,
    input  logic                fire_i,
    input  logic         [31:0] data_i,
    input  logic                last_i,
    input  logic                taken_i,
    output logic                class_valid_o,
    output logic                done_o,
    output hdr_t                hdr_o,
    output logic         [ 5:0] mcast_bin_o,
    output ring_fields_t        ring_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned WordIdxW = 3;
  localparam logic [15:0] VlanTpid = 16'h8100;

  typedef logic [WordIdxW-1:0] word_idx_t;

  word_idx_t word_q;
  logic class_valid_q, done_q;
  mac_addr_t da_q, sa_q;
  logic vlan_q, ring_ctrl_q;
  logic [ 2:0] pcp_q;
  logic [31:0] crc_q;
  logic [ 5:0] bin_q;

  logic [7:0] byte0, byte1, byte2, byte3;
  logic [15:0] type_field;

  // verilator lint_off UNUSEDSIGNAL
  // only the six bin bits are kept
  logic [31:0] crc_da;
  // verilator lint_on UNUSEDSIGNAL

  assign byte0 = data_i[7:0];
  assign byte1 = data_i[15:8];
  assign byte2 = data_i[23:16];
  assign byte3 = data_i[31:24];
  assign type_field = {byte0, byte1};

  // The bin is the top six bits of the MSB-first CRC register, which are bits 0..5 of our
  // reflected register in reverse order.
  assign crc_da = lrs_crc_pkg::crc32_step(crc_q, {16'h0, data_i[15:0]}, 16);

  // header words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      class_valid_q <= 1'b0;
      done_q <= 1'b0;
      da_q <= '0;
      sa_q <= '0;
      vlan_q <= 1'b0;
      ring_ctrl_q <= 1'b0;
      pcp_q <= '0;
      crc_q <= '0;
      bin_q <= '0;
    end else begin
      if (taken_i) begin
        class_valid_q <= 1'b0;
        done_q <= 1'b0;
      end

      if (fire_i) begin
        if (word_q != '1) begin
          word_q <= word_q + 1'b1;
        end

        unique case (word_q)
          3'd0: begin
            da_q[47:16] <= {byte0, byte1, byte2, byte3};
            crc_q <= lrs_crc_pkg::crc32_step(lrs_crc_pkg::CrcInit, data_i, 32);
            vlan_q <= 1'b0;
            ring_ctrl_q <= 1'b0;
            pcp_q <= '0;
          end
          3'd1: begin
            da_q[15:0] <= {byte0, byte1};
            sa_q[47:32] <= {byte2, byte3};
            bin_q <= {crc_da[0], crc_da[1], crc_da[2], crc_da[3], crc_da[4], crc_da[5]};
          end
          3'd2: begin
            sa_q[31:0] <= {byte0, byte1, byte2, byte3};
          end
          3'd3: begin
            class_valid_q <= 1'b1;
            vlan_q <= (type_field == VlanTpid);
            pcp_q <= byte2[7:5];
            ring_ctrl_q <= (type_field != VlanTpid) && (type_field == ring_etype_i) &&
                (da_q == ring_group_i);
          end
          default: ;
        endcase

        if (last_i) begin
          word_q <= '0;
          class_valid_q <= 1'b1;
          done_q <= 1'b1;
        end
      end
    end
  end

  // ring-control fields
  // The origin is the source address, which the header registers already hold.
  if (RingFields) begin : gen_ring
    ring_type_e kind_q;
    logic [7:0] flags_q, port_q;
    ring_seq_t seq_q, topo_seq_q, close_seq_q;
    logic [31:0] tstamp_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kind_q <= ring_type_e'('0);
        flags_q <= '0;
        seq_q <= '0;
        topo_seq_q <= '0;
        port_q <= '0;
        close_seq_q <= '0;
        tstamp_q <= '0;
      end else if (fire_i) begin
        unique case (word_q)
          3'd3: begin
            kind_q  <= ring_type_e'(byte2[3:0]);
            flags_q <= byte3;
          end
          3'd4: begin
            seq_q <= {byte0, byte1};
            topo_seq_q <= {byte2, byte3};
          end
          3'd5: begin
            port_q <= byte0;
            close_seq_q <= {byte2, byte3};
          end
          3'd6: begin
            tstamp_q <= {byte0, byte1, byte2, byte3};
          end
          default: ;
        endcase
      end
    end

    assign ring_o = '{
            kind: kind_q,
            flags: flags_q,
            seq: seq_q,
            topo_seq: topo_seq_q,
            port: port_q,
            close_seq: close_seq_q,
            tstamp: tstamp_q,
            origin: sa_q
        };
  end else begin : gen_no_ring
    assign ring_o = '0;
  end

  assign class_valid_o = class_valid_q;
  assign done_o = done_q;
  assign mcast_bin_o = bin_q;
  assign hdr_o = '{da: da_q, sa: sa_q, vlan: vlan_q, pcp: pcp_q, ring_ctrl: ring_ctrl_q};

  // checks
  `LRS_ASSERT(NoWordBeforeTaken, fire_i && done_q |-> taken_i, clk_i, rst_ni)
  `LRS_ASSERT(TakenOnlyWhenDone, taken_i |-> done_q, clk_i, rst_ni)
  `LRS_ASSERT(DoneImpliesClass, done_q |-> class_valid_q, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(FireKnown, fire_i, clk_i, rst_ni)

endmodule
