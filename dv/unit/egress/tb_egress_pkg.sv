// Egress testbench types
package tb_egress_pkg;
  import lrs_pkg::*;

  class tb_frame;
    int               id;
    cell_t            head;
    int               cells            [$];
    int               len;
    int               ncells;
    queue_id_e        queue;
    bit               ring_test;
    bit               urgent;
    bit               notify;
    bit               engine;
    bit               tstamp;
    epoch_t           epoch;
    int               lookup_flushes;
    bit               stale_at_enqueue;
    logic      [31:0] words            [$];
    bit               cut;
    bit               abort_expected;
    bit               replaced;
    bit               superseded;
    int               cuts;
    int               cut_cycle;
    int               replaced_cycle;

    function int nwords();
      return (len + 3) / 4;
    endfunction
  endclass

  // consumer behaviour of the transmit stream
  typedef enum int {
    TX_RANDOM,
    TX_PACED,
    TX_ALWAYS,
    TX_HOLD
  } tx_mode_e;

endpackage
