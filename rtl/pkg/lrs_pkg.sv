// Lepel-RSW shared types and sizes
package lrs_pkg;

  // ports
  localparam int unsigned NumPorts = 5;
  localparam int unsigned NumMacPorts = 4;
  localparam int unsigned CpuPort = 4;
  localparam int unsigned NumRingPorts = 2;
  localparam int unsigned PortIdW = 3;

  typedef logic [PortIdW-1:0] port_id_t;
  typedef logic [NumPorts-1:0] port_mask_t;

  typedef enum logic [1:0] {
    PORT_DISABLED   = 2'd0,
    PORT_BLOCKING   = 2'd1,
    PORT_FORWARDING = 2'd2
  } port_state_e;

  // ingress sources and buffer requesters
  localparam int unsigned NumSources = 6;  // four MACs, CPU transmit, ring engine generator
  localparam int unsigned SrcRing = 5;
  localparam int unsigned NumBufReq = 11;  // six writers, then five egress readers
  localparam int unsigned BufReqEgress0 = 6;

  // frame sizes, FCS included where named Wire
  localparam int unsigned MinWireBytes = 64;
  localparam int unsigned MaxWireBytes = 1518;
  localparam int unsigned MaxTaggedWireBytes = 1522;
  localparam int unsigned MinTxBytes = 60;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned LenW = 11;

  typedef logic [LenW-1:0] frame_len_t;

  // shared buffer
  localparam int unsigned NumCells = 512;
  localparam int unsigned CellBytes = 128;
  localparam int unsigned CellWords = 32;
  localparam int unsigned CellW = 9;
  localparam int unsigned WordOffW = 5;
  localparam int unsigned BufAddrW = CellW + WordOffW;
  localparam int unsigned BufWords = NumCells * CellWords;
  localparam int unsigned ReserveCells = 8;
  localparam int unsigned MaxFrameCells = 12;
  localparam int unsigned FrameCellsW = 4;

  typedef logic [CellW-1:0] cell_t;
  typedef logic [BufAddrW-1:0] buf_addr_t;
  typedef logic [CellW:0] cell_count_t;
  typedef logic [FrameCellsW-1:0] frame_cells_t;

  // queues
  localparam int unsigned NumDataQueues = 4;
  localparam int unsigned NumQueues = 5;
  localparam int unsigned RingQueueFrames = 2;

  typedef logic [1:0] prio_t;

  typedef enum logic [2:0] {
    QUEUE_DATA0 = 3'd0,
    QUEUE_DATA1 = 3'd1,
    QUEUE_DATA2 = 3'd2,
    QUEUE_DATA3 = 3'd3,
    QUEUE_RING  = 3'd4
  } queue_id_e;

  // FDB
  localparam int unsigned FdbSets = 512;
  localparam int unsigned FdbWays = 4;
  localparam int unsigned FdbSetW = 9;
  localparam int unsigned EpochW = 4;

  typedef logic [47:0] mac_addr_t;  // first byte on the wire in [47:40]
  typedef logic [FdbSetW-1:0] fdb_set_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef epoch_t [NumPorts-1:0] port_epochs_t;

  typedef struct packed {
    logic      valid;
    logic      is_static;
    logic      age;
    epoch_t    epoch;
    port_id_t  port;
    mac_addr_t mac;
  } fdb_entry_t;

  localparam int unsigned FdbEntryW = $bits(fdb_entry_t);

  // set index, XOR fold of the address
  function automatic fdb_set_t fdb_hash(mac_addr_t mac);
    fdb_set_t set;
    set = mac[8:0] ^ mac[17:9] ^ mac[26:18] ^ mac[35:27] ^ mac[44:36] ^ {6'd0, mac[47:45]};
    return set;
  endfunction

  // word streams: byte k of a word in bits [8k+7:8k], byte 0 first on the wire
  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  bytes;  // valid bytes minus one, on the last word
    logic        last;
  } word_t;

  typedef struct packed {
    logic fcs;
    logic align;
    logic runt;
    logic oversize;
    logic rx_er;
    logic aborted;
    logic overflow;
  } rx_err_t;

  typedef struct packed {
    rx_err_t     err;
    frame_len_t  len;     // bytes without FCS
    logic [31:0] tstamp;  // SFD at the pins, core cycles
  } rx_status_t;

  // per-frame control of a source that bypasses the lookup
  typedef struct packed {
    logic       directed;
    port_mask_t mask;
    queue_id_e  queue;
    logic       tstamp;    // transmitting MAC inserts its SFD time
    logic       urgent;    // ring-control frame that aborts the data frame in progress
    logic       notify;    // egress reports while the frame waits or is sent (drop window)
  } src_ctrl_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  bytes;
    logic        last;
    logic        abort;   // ends the frame with the complemented FCS, data not sent
    logic        tstamp;  // on the first word
  } tx_word_t;

  // header seen by the parser of each source
  typedef struct packed {
    mac_addr_t  da;
    mac_addr_t  sa;
    logic       vlan;
    logic [2:0] pcp;
    logic       ring_ctrl;
  } hdr_t;

  // frame handed from a writer to the forwarding decision
  typedef struct packed {
    cell_t        head;
    cell_t        tail;
    frame_cells_t ncells;
    frame_len_t   len;
    logic         truncated;
    rx_status_t   status;
    src_ctrl_t    ctrl;
  } frame_rec_t;

  // FDB lookup with learn
  typedef struct packed {
    mac_addr_t da;
    mac_addr_t sa;
    port_id_t  src;
    logic      lookup;
    logic      learn;
  } fdb_req_t;

  typedef struct packed {
    logic         hit;
    port_id_t     port;
    port_epochs_t epochs;  // every port's epoch at the compare
  } fdb_rsp_t;

  typedef enum logic [1:0] {
    FDB_CMD_READ   = 2'd0,
    FDB_CMD_ADD    = 2'd1,
    FDB_CMD_DELETE = 2'd2
  } fdb_cmd_e;

  typedef enum logic [1:0] {
    FDB_RES_OK        = 2'd0,
    FDB_RES_NOT_FOUND = 2'd1,
    FDB_RES_FULL      = 2'd2
  } fdb_res_e;

  typedef struct packed {
    fdb_cmd_e  cmd;
    mac_addr_t mac;
    port_id_t  port;
    logic      is_static;
  } fdb_cpu_req_t;

  typedef struct packed {
    fdb_res_e   res;
    fdb_entry_t entry;
  } fdb_cpu_rsp_t;

  // enqueue of one stored frame to its destinations
  typedef struct packed {
    cell_t        head;
    cell_t        tail;
    frame_cells_t ncells;
    frame_len_t   len;
    queue_id_e    queue;
    logic         ring_test;  // ring-control test frame, one per ring queue
    logic         urgent;
    logic         notify;
    logic         tstamp;
    port_mask_t   mask;       // an empty mask frees the frame
    port_epochs_t epochs;     // from the lookup that chose the mask
  } enq_t;

  // queue entry held by an egress port
  typedef struct packed {
    cell_t      head;
    frame_len_t len;
    epoch_t     epoch;
    logic       ring_test;
    logic       urgent;
    logic       notify;
    logic       tstamp;
  } qentry_t;

  // read latency of the buffer RAM from grant to rvalid
  localparam int unsigned BufReadLatency = 3;

  // buffer RAM access
  typedef struct packed {
    logic        we;
    buf_addr_t   addr;
    logic [31:0] wdata;
  } buf_req_t;

  // configuration and status
  typedef struct packed {
    mac_addr_t            station;
    logic                 cpu_bcast;
    logic                 cpu_promisc;
    logic [63:0]          mcast_hash;
    logic [7:0][1:0]      pcp_map;
    prio_t [NumPorts-1:0] default_prio;
    logic [15:0]          ring_etype;
    mac_addr_t            ring_group;
    logic                 ring_manager;
  } cls_cfg_t;

  typedef cell_count_t [NumQueues-1:0] queue_thresh_t;

  // MAC counters
  typedef enum logic [3:0] {
    MAC_CNT_RX_FRAMES = 4'd0,
    MAC_CNT_RX_BYTES  = 4'd1,
    MAC_CNT_TX_FRAMES = 4'd2,
    MAC_CNT_TX_BYTES  = 4'd3,
    MAC_CNT_FCS       = 4'd4,
    MAC_CNT_ALIGN     = 4'd5,
    MAC_CNT_RUNT      = 4'd6,
    MAC_CNT_OVERSIZE  = 4'd7,
    MAC_CNT_RX_ER     = 4'd8,
    MAC_CNT_ABORTED   = 4'd9,
    MAC_CNT_OVERFLOW  = 4'd10,
    MAC_CNT_UNDERRUN  = 4'd11
  } mac_cnt_e;

  localparam int unsigned NumMacCnt = 12;

  typedef logic [NumMacCnt-1:0][31:0] mac_cnt_t;

  // switch counters
  typedef enum logic [2:0] {
    SW_CNT_LEARN_FULL = 3'd0,
    SW_CNT_NO_CELL    = 3'd1,
    SW_CNT_BLOCKED    = 3'd2,
    SW_CNT_TAIL_DROP  = 3'd3,
    SW_CNT_DISCARD    = 3'd4
  } sw_cnt_e;

  function automatic logic [31:0] sat_inc(logic [31:0] value, logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

endpackage
