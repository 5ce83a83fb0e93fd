// Ring-control frame layout
package lrs_ring_pkg;

  // 60 bytes before the FCS, untagged, fields in network byte order
  localparam int unsigned RingFrameBytes = 60;
  localparam int unsigned OffsetEtype = 12;
  localparam int unsigned OffsetType = 14;
  localparam int unsigned OffsetFlags = 15;
  localparam int unsigned OffsetSeq = 16;
  localparam int unsigned OffsetTopoSeq = 18;
  localparam int unsigned OffsetPort = 20;
  localparam int unsigned OffsetTstamp = 24;
  localparam int unsigned TstampWord = OffsetTstamp / 4;

  typedef enum logic [3:0] {
    RING_TEST      = 4'd1,
    RING_TOPO      = 4'd2,
    RING_LINK_DOWN = 4'd3,
    RING_LINK_UP   = 4'd4
  } ring_type_e;

  localparam int unsigned FlagOpen = 0;  // manager's ring state, or the change announced

  typedef struct packed {
    ring_type_e  kind;
    logic [7:0]  flags;
    logic [15:0] seq;
    logic [15:0] topo_seq;
    logic [7:0]  port;
    logic [31:0] tstamp;
  } ring_fields_t;

  localparam logic [15:0] DefaultEtype = 16'h88B5;
  localparam logic [47:0] DefaultGroup = 48'h03_4C_52_53_00_01;

endpackage
