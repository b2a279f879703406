package gec_pkg;

  // mac bus
  localparam int SEG_NUM = 4;
  localparam int SEG_BYTES = 64;
  localparam int SEG_W = SEG_BYTES * 8;
  localparam int EMPTY_W = $clog2(SEG_BYTES);
  localparam int HANDLE_W = 16;

  // frame order and time
  localparam int SEQ_W = 16;
  localparam int TIME_W = 8;
  localparam int LEN_W = 14;
  localparam int MAX_FRAME_LEN = 9600;

  // header window and lanes
  localparam int WIN_BYTES = 256;
  localparam int WIN_W = WIN_BYTES * 8;
  localparam int CAP_W = $clog2(WIN_BYTES) + 1;
  localparam int LAYER_OFF_W = $clog2(WIN_BYTES);
  localparam int LANE_NUM = 2;
  localparam int HQ_DEPTH = 32;

  // parser
  localparam int STAGE_MAX = 10;
  localparam int LAYER_CNT_W = 4;
  localparam int VIEW_BYTES = 64;
  localparam int VIEW_W = VIEW_BYTES * 8;
  localparam int VIEW_OFF_W = $clog2(VIEW_BYTES);
  localparam int JT_MAX = 128;
  localparam int JT_IDX_W = $clog2(JT_MAX);
  localparam int UC_MAX = 64;
  localparam int UC_IDX_W = $clog2(UC_MAX);
  localparam int STATE_W = 8;
  localparam int PROTO_W = 16;
  localparam int JT_KEY_W = STATE_W + PROTO_W;
  localparam int FIELD_NUM = 4;
  localparam int CONT_NUM = 16;
  localparam int CONT_W = 32;
  localparam int CONT_IDX_W = $clog2(CONT_NUM);
  localparam int HDR_LEN_W = 12;
  localparam int CURSOR_W = 13;

  // criteria, rules, actions
  localparam int CRIT_PER_BANK_MAX = 32;
  localparam int CRIT_MAX = CONT_NUM * CRIT_PER_BANK_MAX;
  localparam int CRIT_IDX_W = $clog2(CRIT_MAX);
  localparam int RULE_MAX = 256;
  localparam int RULE_IDX_W = $clog2(RULE_MAX);
  localparam int RULE_SEG_NUM = 8;
  localparam int RULE_SEG_W = CRIT_MAX / RULE_SEG_NUM;
  localparam int ACTION_W = 64;
  localparam int PKT_CNT_W = 48;
  localparam int BYTE_CNT_W = 64;

  // section latencies in cycles
  localparam int LATENCY = 72;
  localparam int CAPTURE_LAT = 3;
  localparam int QREAD_LAT = 2;
  localparam int PRS_LAT = 3 * STAGE_MAX;
  localparam int CRT_LAT = 2;
  localparam int RUL_LAT = 5;
  localparam int ACT_LAT = 4;
  localparam int OUT_LAT = 2;
  localparam int LANE_LAT = PRS_LAT + CRT_LAT + RUL_LAT + ACT_LAT;
  localparam int RELEASE_OFFSET = LATENCY - OUT_LAT;
  localparam int AGE_LIMIT = RELEASE_OFFSET - 1 - LANE_LAT - QREAD_LAT - CAPTURE_LAT;

  // storage sizes
  localparam int REC_DEPTH = SEG_NUM * (LATENCY + 2);
  localparam int PEND_DEPTH = 32;
  // record fifo, the ram body and the head window past the four being loaded
  localparam int REC_RAM_DEPTH = 1024;
  localparam int REC_FIFO_DEPTH = REC_RAM_DEPTH + 2 * SEG_NUM;
  localparam int RES_FIFO_DEPTH = 64;
  localparam int CNT_QUEUE_DEPTH = 32;
  localparam int CNT_PUSH_NUM = SEG_NUM + 1;

  // host interface
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int CMD_DATA_WORDS = 33;
  localparam int CMD_DATA_W = CMD_DATA_WORDS * AXIL_DATA_W;
  localparam int TBL_ADDR_W = 12;
  localparam int STAT_NUM = 15;
  localparam int STAT_W = 64;
  localparam int IRQ_NUM = 7;
  localparam logic [31:0] ID_VALUE = 32'h4745_4331;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // descriptor stream
  localparam int DESC_W = 256;
  localparam int DESC_SLOTS = 4;
  localparam int AXIS_DATA_W = DESC_W * DESC_SLOTS;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;

  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [CAP_W-1:0] cap_t;
  typedef logic [UC_IDX_W-1:0] uc_idx_t;
  typedef logic [RULE_IDX_W-1:0] rule_idx_t;
  typedef logic [LAYER_OFF_W-1:0] layer_off_t;

  typedef enum logic [1:0] {
    CAUSE_NONE    = 2'd0,
    CAUSE_QFULL   = 2'd1,
    CAUSE_AGE     = 2'd2,
    CAUSE_DEMOTED = 2'd3
  } cause_e;

  typedef struct packed {
    logic layers;
    logic zero_len;
    logic trunc;
    logic overrun;
  } exc_t;

  typedef struct packed {
    logic [1:0]  rsvd;
    logic [7:0]  flags;
    logic [7:0]  queue_id;
    logic [13:0] slice_len;
    logic [31:0] port_mask;
  } action_t;

  typedef struct packed {
    logic [39:0]                rsvd_hi;
    layer_off_t [STAGE_MAX-1:0] layer_off;
    logic [2:0]                 rsvd_lo;
    logic                       lane;
    logic [LAYER_CNT_W-1:0]     layer_cnt;
    action_t                    action;
    exc_t                       exc;
    logic                       oversize;
    logic                       mac_err;
    cause_e                     cause;
    rule_idx_t                  rule;
    logic                       rule_hit;
    logic                       classified;
    len_t                       length;
    seq_t                       seq;
    handle_t                    handle;
  } desc_t;

  // parser program
  typedef struct packed {
    logic                  en;
    logic [1:0]            size;
    logic [VIEW_OFF_W-1:0] off;
    logic [CONT_IDX_W-1:0] cont;
  } field_t;

  typedef struct packed {
    logic                   valid;
    logic [STATE_W-1:0]     state;
    logic                   last;
    logic [VIEW_OFF_W-1:0]  key_off_hi;
    logic [7:0]             key_mask_hi;
    logic [VIEW_OFF_W-1:0]  key_off_lo;
    logic [7:0]             key_mask_lo;
    logic [VIEW_OFF_W-1:0]  len_off;
    logic [7:0]             len_mask;
    logic [2:0]             len_shift;
    logic [3:0]             len_scale;
    logic [7:0]             len_bias;
    field_t [FIELD_NUM-1:0] fields;
  } ucode_t;

  typedef struct packed {
    logic                valid;
    uc_idx_t             next;
    logic [JT_KEY_W-1:0] mask;
    logic [JT_KEY_W-1:0] key;
  } jump_t;

  typedef struct packed {
    logic              valid;
    logic [CONT_W-1:0] mask;
    logic [CONT_W-1:0] value;
  } crit_t;

  typedef struct packed {
    logic                valid;
    logic [CRIT_MAX-1:0] mask;
    logic [CRIT_MAX-1:0] value;
  } rule_t;

  typedef struct packed {
    logic [BYTE_CNT_W-1:0] bytes;
    logic [63-PKT_CNT_W:0] rsvd;
    logic [PKT_CNT_W-1:0]  packets;
  } counter_t;

  // frame records
  typedef struct packed {
    seq_t    seq;
    handle_t handle;
    len_t    length;
    logic    mac_err;
    logic    oversize;
    logic    dispatched;
    logic    lane;
    cause_e  cause;
  } rec_t;

  // lane traffic
  typedef struct packed {
    logic valid;
    logic tok;
    seq_t seq;
    cap_t cap_len;
    logic longer;
  } lane_in_t;

  typedef struct packed {
    logic                       valid;
    logic                       tok;
    seq_t                       seq;
    layer_off_t [STAGE_MAX-1:0] layer_off;
    logic [LAYER_CNT_W-1:0]     layer_cnt;
    exc_t                       exc;
  } lane_meta_t;

  typedef struct packed {
    lane_meta_t meta;
    logic       rule_hit;
    rule_idx_t  rule;
    action_t    action;
    logic       action_valid;
  } lane_res_t;

  // host commands
  typedef enum logic [3:0] {
    TBL_START   = 4'd0,
    TBL_JUMP    = 4'd1,
    TBL_UCODE   = 4'd2,
    TBL_CRIT    = 4'd3,
    TBL_RULE    = 4'd4,
    TBL_ACTION  = 4'd5,
    TBL_DEFAULT = 4'd6,
    TBL_COUNTER = 4'd7
  } table_e;

  typedef enum logic [1:0] {
    OP_READ       = 2'd0,
    OP_WRITE      = 2'd1,
    OP_READ_CLEAR = 2'd2
  } op_e;

  typedef struct packed {
    table_e                table_id;
    op_e                   op;
    logic [TBL_ADDR_W-1:0] addr;
  } cmd_t;

  // counter queue entries
  typedef struct packed {
    logic      tok;
    rule_idx_t rule;
    len_t      length;
  } cnt_entry_t;

  // statistic events, counts per cycle
  typedef struct packed {
    logic [2:0] frames_in;
    logic [2:0] bypass_qfull;
    logic [1:0] bypass_age;
    logic [2:0] discard;
    logic       bus_error;
  } ing_ev_t;

  typedef struct packed {
    logic [2:0] desc_out;
    logic [2:0] classified;
    logic [2:0] no_rule;
    logic [2:0] demoted;
    logic [2:0] lost;
    logic [2:0] exc_overrun;
    logic [2:0] exc_trunc;
    logic [2:0] exc_zero;
    logic [2:0] exc_layers;
    logic [2:0] mac_err;
    logic [2:0] oversize;
  } out_ev_t;

  // statistics and interrupts
  typedef enum int {
    STAT_FRAMES_IN    = 0,
    STAT_DESC_OUT     = 1,
    STAT_CLASSIFIED   = 2,
    STAT_NO_RULE      = 3,
    STAT_BYPASS_QFULL = 4,
    STAT_BYPASS_AGE   = 5,
    STAT_DEMOTED      = 6,
    STAT_LOST         = 7,
    STAT_EXC_OVERRUN  = 8,
    STAT_EXC_TRUNC    = 9,
    STAT_EXC_ZERO     = 10,
    STAT_EXC_LAYERS   = 11,
    STAT_DISCARD      = 12,
    STAT_MAC_ERR      = 13,
    STAT_OVERSIZE     = 14
  } stat_e;

  typedef enum int {
    IRQ_CMD_DONE    = 0,
    IRQ_CMD_REFUSED = 1,
    IRQ_LOST        = 2,
    IRQ_DEMOTED     = 3,
    IRQ_BYPASS      = 4,
    IRQ_DISCARD     = 5,
    IRQ_BUS_ERROR   = 6
  } irq_e;

  localparam int JUMP_W = $bits(jump_t);
  localparam int UCODE_W = $bits(ucode_t);
  localparam int CRIT_W = $bits(crit_t);
  localparam int RULE_W = $bits(rule_t);
  localparam int COUNTER_W = $bits(counter_t);

endpackage
