package gec_pss_pkg;

  // mac bus
  localparam int SEG_NUM = 4;
  localparam int SEG_BYTES = 64;
  localparam int SEG_W = SEG_BYTES * 8;
  localparam int EMPTY_W = $clog2(SEG_BYTES);
  localparam int SEG_LEN_W = $clog2(SEG_BYTES + 1);
  localparam int POS_IDX_W = $clog2(SEG_BYTES);
  localparam int HANDLE_W = 16;

  // frames
  localparam int SEQ_W = 16;
  localparam int SCAN_BYTES = 16384;
  localparam int OFFSET_W = $clog2(SCAN_BYTES);
  localparam int LEN_W = OFFSET_W + 1;
  localparam int SEG_IDX_W = OFFSET_W - POS_IDX_W;
  localparam int TIMEOUT_CYCLES = 128;
  localparam int AGE_W = $clog2(TIMEOUT_CYCLES + 1);

  // signatures
  localparam int SIG_NUM_MAX = 32;
  localparam int SIG_IDX_W = $clog2(SIG_NUM_MAX);
  localparam int SIG_BYTES = 16;
  localparam int SIG_SLOT_W = $clog2(SIG_BYTES);
  localparam int CARRY_BYTES = SIG_BYTES - 1;
  localparam int VIEW_BYTES = CARRY_BYTES + SEG_BYTES;
  localparam int VIEW_W = VIEW_BYTES * 8;
  localparam int BANK_NUM = 2;
  localparam int EPOCH_W = 8;

  // results and counters
  localparam int RESULT_W = 128;
  localparam int CLOSE_NUM = SEG_NUM + 1;
  localparam int CLOSE_NUM_W = $clog2(CLOSE_NUM + 1);
  localparam int QUEUE_DEPTH = 1024;
  localparam int SIG_CNT_W = 48;
  localparam int STAT_W = 48;

  // stream and host
  localparam int AXIS_SLOTS = 4;
  localparam int AXIS_DATA_W = AXIS_SLOTS * RESULT_W;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  // unit latencies in cycles, from the bus cycle that closes a frame
  localparam int ING_LAT = 2;
  localparam int CMP_LAT = 3;
  localparam int ACC_LAT = 2;
  localparam int OUT_LAT = 3;
  localparam int LATENCY = ING_LAT + CMP_LAT + ACC_LAT + OUT_LAT;

  // table words of one signature, at 0x800 + 0x40 * signature + 4 * word
  localparam int SIG_WORDS = 16;
  localparam int SIG_WORD_W = $clog2(SIG_WORDS);
  localparam int WORD_VALUE = 0;
  localparam int WORD_MASK = 4;
  localparam int WORD_CTRL = 8;
  localparam int WORD_WINDOW = 9;

  // statistics
  localparam int STAT_FRAMES = 0;
  localparam int STAT_MATCHED = 1;
  localparam int STAT_LOST = 2;
  localparam int STAT_BUS_ERR = 3;
  localparam int STAT_DISCARD = 4;
  localparam int STAT_MAC_ERR = 5;
  localparam int STAT_NUM = 6;

  // interrupt status bits
  localparam int IRQ_COMMIT_DONE = 0;
  localparam int IRQ_REFUSED = 1;
  localparam int IRQ_LOST = 2;
  localparam int IRQ_BUS_ERR = 3;
  localparam int IRQ_DISCARD = 4;
  localparam int IRQ_NUM = 5;

  localparam logic [31:0] ID_VALUE = 32'h5053_5331;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // one signature, byte slot SIG_BYTES-1 holds the last byte
  typedef struct packed {
    logic [SIG_BYTES-1:0][7:0] value;
    logic [SIG_BYTES-1:0][7:0] mask;
    logic                      enable;
    logic                      nocase;
    logic [SIG_SLOT_W-1:0]     len_m1;
    logic [OFFSET_W-1:0]       win_start;
    logic [OFFSET_W-1:0]       win_end;
  } pss_sig_t;

  // one segment slot as the compare sees it, view byte CARRY_BYTES is
  // segment byte 0
  typedef struct packed {
    logic                     scan;
    logic                     bank;
    logic [SEG_IDX_W-1:0]     seg_idx;
    logic [SEG_LEN_W-1:0]     bytes;
    logic [VIEW_BYTES-1:0][7:0] view;
  } pss_slot_t;

  // compare result of one slot
  typedef struct packed {
    logic [SIG_NUM_MAX-1:0] match;
    logic                   found;
    logic [POS_IDX_W-1:0]   first_pos;
    logic [SIG_IDX_W-1:0]   first_sig;
  } pss_hit_t;

  // per slot bookkeeping for the accumulator
  typedef struct packed {
    logic                 scan;
    logic                 sop;
    logic [SEG_IDX_W-1:0] seg_idx;
  } pss_track_t;

  // a frame closed for scanning
  typedef struct packed {
    logic                valid;
    logic [SEQ_W-1:0]    seq;
    logic [HANDLE_W-1:0] handle;
    logic [LEN_W-1:0]    length;
    logic [EPOCH_W-1:0]  epoch;
    logic                scanned;
    logic                mac_err;
    logic                bus_err;
    logic                oversize;
    logic                timeout;
  } pss_close_t;

  // result as it leaves on the stream
  typedef struct packed {
    logic [10:0]            reserved3;
    logic                   scanned;
    logic                   timeout;
    logic                   oversize;
    logic                   bus_err;
    logic                   mac_err;
    logic [EPOCH_W-1:0]     epoch;
    logic [1:0]             reserved2;
    logic [OFFSET_W-1:0]    first_end;
    logic [2:0]             reserved1;
    logic [SIG_IDX_W-1:0]   first_sig;
    logic [SIG_NUM_MAX-1:0] match;
    logic                   found;
    logic [LEN_W-1:0]       length;
    logic [HANDLE_W-1:0]    handle;
    logic [SEQ_W-1:0]       seq;
  } pss_result_t;

endpackage
