// Ring-control frame layout and ring engine types
package lrs_ring_pkg;

  // 60 bytes before the FCS, untagged, fields in network byte order
  localparam int unsigned RingFrameBytes = 60;
  localparam int unsigned RingFrameWords = RingFrameBytes / 4;
  localparam int unsigned OffsetEtype = 12;
  localparam int unsigned OffsetType = 14;
  localparam int unsigned OffsetFlags = 15;
  localparam int unsigned OffsetSeq = 16;
  localparam int unsigned OffsetTopoSeq = 18;
  localparam int unsigned OffsetPort = 20;
  localparam int unsigned OffsetCloseSeq = 22;
  localparam int unsigned OffsetTstamp = 24;
  localparam int unsigned TstampWord = OffsetTstamp / 4;

  typedef enum logic [3:0] {
    RING_TEST       = 4'd1,
    RING_TOPO       = 4'd2,
    RING_LINK_DOWN  = 4'd3,
    RING_LINK_UP    = 4'd4,
    RING_CONTINUITY = 4'd5
  } ring_type_e;

  // flags byte
  localparam int unsigned FlagOpen = 0;  // manager's ring state, or the change announced
  localparam int unsigned FlagUrgent = 1;  // test frame of an urgent round
  localparam int unsigned FlagRelease = 2;  // topology change that frees ports held before a round
  localparam int unsigned FlagLocate = 2;  // test frame that asks clients to report a Disabled port
  localparam int unsigned FlagRestart = 3;  // test frame of a manager that has not closed since its enable
  localparam int unsigned FlagUnknown = 3;  // link-down report sent before the client's first test frame
  localparam int unsigned FlagDeaf = 0;  // continuity frame of a port that hears nothing

  typedef logic [15:0] ring_seq_t;
  typedef logic [15:0] etype_t;

  typedef struct packed {
    ring_type_e kind;
    logic [7:0] flags;
    ring_seq_t seq;
    ring_seq_t topo_seq;
    logic [7:0] port;
    ring_seq_t close_seq;  // manager's closing round, test frames and topology changes
    logic [31:0] tstamp;
    logic [47:0] origin;  // source address of the frame
  } ring_fields_t;

  localparam logic [15:0] DefaultEtype = 16'h88B5;
  localparam logic [47:0] DefaultGroup = 48'h03_4C_52_53_00_01;

  // serial comparison, a newer than b
  function automatic logic seq_newer(ring_seq_t a, ring_seq_t b);
    ring_seq_t diff;
    diff = a - b;
    return (diff != '0) && !diff[15];
  endfunction

  // protocol limits
  localparam int unsigned IntervalMinUs = 50;
  localparam int unsigned IntervalMaxUs = 20_000;
  localparam int unsigned IntervalW = 15;
  localparam int unsigned ThresholdMin = 2;
  localparam int unsigned ThresholdMax = 8;
  localparam int unsigned RepeatsMin = 1;
  localparam int unsigned RepeatsMax = 15;
  localparam int unsigned SpacingMinUs = 124;  // one 1522-byte frame with preamble and gap
  localparam int unsigned UrgentSpacingUs = 140;
  localparam int unsigned UrgentWaitMinUs = 60;  // an urgent round ends no earlier
  localparam int unsigned StaleAgeRounds = 16_384;  // no report is stale past this many rounds
  localparam int unsigned RingSwitchesMax = 16;
  localparam int unsigned HoldPerSwitchUs = 150;  // restart hold, per switch in the ring
  localparam int unsigned RingHoldW = 16;
  localparam int unsigned MissW = 4;
  localparam int unsigned NumDirections = 2;

  // link continuity on each ring port
  localparam int unsigned ContinuityIdleUs = 10;  // idle transmit time before a continuity frame
  localparam int unsigned ContinuityLossUs = 30;  // receive silence that fails the port
  localparam int unsigned ContinuityErrors = 2;  // bad frames in a row that fail the port

  // configuration from the register file
  typedef struct packed {
    logic                 enable;
    logic                 manager;
    logic                 swap;         // primary is port 1, secondary port 0
    logic [IntervalW-1:0] interval_us;  // 50 to 20,000
    logic [3:0]           threshold;    // 2 to 8
    logic [3:0]           repeats;      // 1 to 15
    logic [15:0]          spacing_us;   // 124 or more
    logic [15:0]          window_us;    // drop window margin
    logic [RingHoldW-1:0] hold_us;      // quiet time from a disable to the next enable
    logic [47:0]          station;
  } ring_cfg_t;

  typedef enum logic [1:0] {
    RING_DISABLED = 2'd0,
    RING_CLOSED   = 2'd1,
    RING_OPEN     = 2'd2,
    RING_LOSS     = 2'd3
  } ring_state_e;

  // status for the register file, direction d is sent on port d and returns on the other port
  typedef struct packed {
    ring_state_e                         state;
    logic                                hold;           // an enable waits for the quiet time
    logic                                other_manager;
    logic                                one_way;        // the loss state is one-way loss
    logic [1:0]                          held;
    logic [1:0]                          silent;
    ring_seq_t                           test_seq;
    ring_seq_t                           topo_seq;
    logic [MissW-1:0]                    miss_shared;
    logic [NumDirections-1:0][MissW-1:0] miss_dir;
    logic [NumDirections-1:0][31:0]      rtt_last;
    logic [NumDirections-1:0][31:0]      rtt_min;
    logic [NumDirections-1:0][31:0]      rtt_max;
  } ring_status_t;

  // status of a disabled engine, and of a manager held by the restart hold
  localparam ring_status_t RingStatusOff = '{state: RING_DISABLED, rtt_min: '1, default: '0};
  localparam ring_status_t RingStatusHolding = '{
      state: RING_DISABLED,
      hold: 1'b1,
      rtt_min: '1,
      default: '0
  };

  // counted events, one pulse each
  typedef enum logic [3:0] {
    RCNT_TEST_SENT     = 4'd0,
    RCNT_TEST_RETURNED = 4'd1,
    RCNT_TEST_LOST     = 4'd2,
    RCNT_TEST_LATE     = 4'd3,
    RCNT_OPENED        = 4'd4,
    RCNT_CLOSED        = 4'd5,
    RCNT_TOPO_SENT     = 4'd6,
    RCNT_TOPO_RECEIVED = 4'd7,
    RCNT_DOWN_SENT     = 4'd8,
    RCNT_DOWN_RECEIVED = 4'd9,
    RCNT_UP_SENT       = 4'd10,
    RCNT_UP_RECEIVED   = 4'd11,
    RCNT_STALE_REPORT  = 4'd12,
    RCNT_OTHER_MANAGER = 4'd13,
    RCNT_WINDOW_DROP   = 4'd14,
    RCNT_LOSS          = 4'd15
  } ring_cnt_e;

  localparam int unsigned NumRingCnt = 16;

  typedef logic [NumRingCnt-1:0] ring_events_t;

  // interrupt causes from the ring engine
  typedef struct packed {
    logic other_manager;
    logic test_loss;
    logic state_change;
  } ring_irq_t;

  // a data frame whose reception overlaps the window is dropped, stop not yet known while active
  typedef struct packed {
    logic        valid;   // start holds a window
    logic        active;  // still open, stop not yet known
    logic [31:0] start;
    logic [31:0] stop;
  } drop_window_t;

  // places of one ring port's ring-control queue, as the generator sees them
  typedef struct packed {
    logic other_busy;  // the place of other frames is taken, waiting or being sent
    logic other_replaceable;  // that frame waits and is not urgent
  } ring_room_t;

  // place of other frames kept for the generator's frame, from its take to its enqueue
  typedef struct packed {
    logic held;
    logic urgent;  // the generator's frame is urgent and may replace a waiting frame
  } ring_hold_t;

  // a frame for the generator, sent on the ring ports in mask that are not Disabled
  typedef struct packed {
    ring_type_e kind;
    logic [7:0] flags;
    ring_seq_t  seq;
    ring_seq_t  topo_seq;
    logic [7:0] port;
    ring_seq_t  close_seq;
    logic [1:0] mask;
    logic       urgent;
    logic       notify;
  } ring_tx_req_t;

endpackage
