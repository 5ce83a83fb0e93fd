// Port MAC internal types
package lrs_mac_pkg;

  import lrs_pkg::*;

  // receive FIFO entries, in this order at the end of a frame: status, timestamp, last word
  typedef enum logic [1:0] {
    RX_DATA   = 2'd0,
    RX_STATUS = 2'd1,
    RX_TSTAMP = 2'd2,
    RX_LAST   = 2'd3
  } rx_kind_e;

  typedef struct packed {
    rx_kind_e    kind;
    logic [1:0]  bytes;
    logic [31:0] data;
  } rx_entry_t;

  typedef struct packed {
    logic [31-$bits(rx_err_t)-LenW:0] unused;
    rx_err_t                          err;
    frame_len_t                       len;
  } rx_status_word_t;

  // receive entries that one frame needs after its data words
  localparam int unsigned RxEndEntries = 3;

  // frames dropped at the SFD for lack of FIFO room cross to the core as a Gray count
  localparam int unsigned RxDropW = 2;

  typedef logic [RxDropW-1:0] rx_drop_t;

  // transmit results, one per frame that was started
  typedef enum logic [1:0] {
    TX_GOOD     = 2'd0,
    TX_UNDERRUN = 2'd1,
    TX_ABORTED  = 2'd2
  } tx_result_e;

  typedef struct packed {
    tx_result_e kind;
    frame_len_t len;
  } tx_result_t;

  // frame start tokens cross as a Gray count
  localparam int unsigned TokenW = 4;

  typedef logic [TokenW-1:0] token_t;

endpackage
