module gec_pss_tbl
  import gec_pss_pkg::*;
#(
    parameter int SIG_NUM = SIG_NUM_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // host write into the shadow bank
    input logic                     i_write,
    input logic [    SIG_IDX_W-1:0] i_write_sig,
    input logic [   SIG_WORD_W-1:0] i_write_word,
    input logic [  AXIL_DATA_W-1:0] i_write_data,
    input logic [AXIL_DATA_W/8-1:0] i_write_strb,

    // host read
    input  logic [  SIG_IDX_W-1:0] i_read_sig,
    input  logic [ SIG_WORD_W-1:0] i_read_word,
    output logic [AXIL_DATA_W-1:0] o_read_data,

    // commit
    input  logic                i_commit,
    output logic                o_commit_pending,
    output logic                o_commit_done,
    input  logic [BANK_NUM-1:0] i_bank_busy,

    // banks
    output logic                                     o_active_bank,
    output logic     [BANK_NUM-1:0][    EPOCH_W-1:0] o_epoch,
    output pss_sig_t [BANK_NUM-1:0][SIG_NUM_MAX-1:0] o_sig
);

  localparam int DATA_W = AXIL_DATA_W;
  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int PART_NUM = SIG_BYTES / STRB_W;

  // table word fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_NOCASE = 1;
  localparam int CTRL_LEN_LSB = 8;
  localparam int WINDOW_START_LSB = 0;
  localparam int WINDOW_END_LSB = 16;

  // banks
  pss_sig_t [BANK_NUM-1:0][SIG_NUM-1:0] sig_r;
  pss_sig_t [BANK_NUM-1:0][SIG_NUM-1:0] sig_nxt;
  logic                                 active_r;
  logic     [BANK_NUM-1:0][EPOCH_W-1:0] epoch_r;
  logic     [BANK_NUM-1:0][EPOCH_W-1:0] epoch_nxt;
  logic     [  DATA_W-1:0]              write_bits;
  pss_sig_t                             write_value;
  pss_sig_t                             write_enable;

  // commit
  logic                                 pending_r;
  logic                                 old_bank;
  logic     [BANK_NUM-1:0][CMP_LAT-1:0] busy_history_r;
  logic     [BANK_NUM-1:0]              bank_idle;
  logic                                 commit_done;

  // read port
  logic                                 read_bank;
  pss_sig_t                             read_entry;
  logic     [PART_NUM-1:0][ DATA_W-1:0] read_value;
  logic     [PART_NUM-1:0][ DATA_W-1:0] read_mask;
  logic     [  DATA_W-1:0]              read_data;

  // byte enables as a bit mask
  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      write_bits[lane*8+:8] = {8{i_write_strb[lane]}};
    end
  end

  // write data at every field position, and the field bits the addressed
  // word and its byte enables cover
  always_comb begin
    write_enable = '0;
    for (int part = 0; part < PART_NUM; part++) begin
      for (int lane = 0; lane < STRB_W; lane++) begin
        write_value.value[STRB_W*part+lane] = i_write_data[8*lane+:8];
        write_value.mask[STRB_W*part+lane]  = i_write_data[8*lane+:8];
        if (i_write_word == SIG_WORD_W'(WORD_VALUE + part)) begin
          write_enable.value[STRB_W*part+lane] = write_bits[8*lane+:8];
        end
        if (i_write_word == SIG_WORD_W'(WORD_MASK + part)) begin
          write_enable.mask[STRB_W*part+lane] = write_bits[8*lane+:8];
        end
      end
    end
    write_value.enable = i_write_data[CTRL_ENABLE];
    write_value.nocase = i_write_data[CTRL_NOCASE];
    write_value.len_m1 = i_write_data[CTRL_LEN_LSB+:SIG_SLOT_W];
    write_value.win_start = i_write_data[WINDOW_START_LSB+:OFFSET_W];
    write_value.win_end = i_write_data[WINDOW_END_LSB+:OFFSET_W];
    if (i_write_word == SIG_WORD_W'(WORD_CTRL)) begin
      write_enable.enable = write_bits[CTRL_ENABLE];
      write_enable.nocase = write_bits[CTRL_NOCASE];
      write_enable.len_m1 = write_bits[CTRL_LEN_LSB+:SIG_SLOT_W];
    end
    if (i_write_word == SIG_WORD_W'(WORD_WINDOW)) begin
      write_enable.win_start = write_bits[WINDOW_START_LSB+:OFFSET_W];
      write_enable.win_end   = write_bits[WINDOW_END_LSB+:OFFSET_W];
    end
  end

  // completion
  // The compare reads the bank during its CMP_LAT stages, so a bank counts as
  // idle only once its busy input has also been low for the CMP_LAT cycles
  // before. The first cycle that can complete is the one after the switch, so
  // the ingress must report a frame's bank from two cycles after its SOP.
  assign old_bank = !active_r;

  always_comb begin
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      bank_idle[bank] = !i_bank_busy[bank] && (busy_history_r[bank] == '0);
    end
  end

  assign commit_done = pending_r && bank_idle[old_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_history_r <= '0;
    end else begin
      for (int bank = 0; bank < BANK_NUM; bank++) begin
        busy_history_r[bank] <= CMP_LAT'({busy_history_r[bank], i_bank_busy[bank]});
      end
    end
  end

  // bank and epoch update
  // Host writes only reach the shadow bank and are refused while a commit is
  // pending, so a write never meets the copy at completion.
  always_comb begin
    sig_nxt   = sig_r;
    epoch_nxt = epoch_r;
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      if (1'(bank) == old_bank) begin
        for (int entry = 0; entry < SIG_NUM; entry++) begin
          if (commit_done) begin
            sig_nxt[bank][entry] = sig_r[!old_bank][entry];
          end else if (i_write && (i_write_sig == SIG_IDX_W'(entry))) begin
            sig_nxt[bank][entry] = (sig_r[bank][entry] & ~write_enable) |
                                   (write_value & write_enable);
          end
        end
        if (i_commit) begin
          epoch_nxt[bank] = epoch_r[!old_bank] + EPOCH_W'(1);
        end else if (commit_done) begin
          epoch_nxt[bank] = epoch_r[!old_bank];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bank = 0; bank < BANK_NUM; bank++) begin
        for (int entry = 0; entry < SIG_NUM; entry++) begin
          sig_r[bank][entry] <= '0;
        end
      end
      epoch_r   <= '0;
      active_r  <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      sig_r    <= sig_nxt;
      epoch_r  <= epoch_nxt;
      active_r <= active_r ^ i_commit;
      if (i_commit) begin
        pending_r <= 1'b1;
      end else if (commit_done) begin
        pending_r <= 1'b0;
      end
    end
  end

  // read port
  // The pulse cycle reads the shadow before the switch and a pending commit
  // reads the new active bank. Both are what the shadow holds after completion.
  assign read_bank = pending_r ? active_r : !active_r;

  always_comb begin
    read_entry = '0;
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      for (int entry = 0; entry < SIG_NUM; entry++) begin
        read_entry |= {$bits(pss_sig_t) {(read_bank == 1'(bank)) &&
                                         (i_read_sig == SIG_IDX_W'(entry))}} & sig_r[bank][entry];
      end
    end
  end

  assign read_value = read_entry.value;
  assign read_mask  = read_entry.mask;

  always_comb begin
    read_data = '0;
    for (int part = 0; part < PART_NUM; part++) begin
      read_data |= {DATA_W{i_read_word == SIG_WORD_W'(WORD_VALUE + part)}} & read_value[part];
      read_data |= {DATA_W{i_read_word == SIG_WORD_W'(WORD_MASK + part)}} & read_mask[part];
    end
    if (i_read_word == SIG_WORD_W'(WORD_CTRL)) begin
      read_data[CTRL_ENABLE] = read_entry.enable;
      read_data[CTRL_NOCASE] = read_entry.nocase;
      read_data[CTRL_LEN_LSB+:SIG_SLOT_W] = read_entry.len_m1;
    end
    if (i_read_word == SIG_WORD_W'(WORD_WINDOW)) begin
      read_data[WINDOW_START_LSB+:OFFSET_W] = read_entry.win_start;
      read_data[WINDOW_END_LSB+:OFFSET_W]   = read_entry.win_end;
    end
  end

  // outputs
  always_comb begin
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      for (int entry = 0; entry < SIG_NUM_MAX; entry++) begin
        o_sig[bank][entry] = (entry < SIG_NUM) ? sig_r[bank][entry] : '0;
      end
    end
  end

  assign o_read_data      = read_data;
  assign o_active_bank    = active_r;
  assign o_epoch          = epoch_r;
  assign o_commit_pending = pending_r || i_commit;
  assign o_commit_done    = commit_done;

  // pragma translate_off
`ifndef SYNTHESIS
  // a frame closes within 128 cycles of its SOP, so a commit completes within
  // 140 cycles of its acceptance
  localparam int PENDING_MAX = 140;
  localparam int PENDING_CNT_W = $clog2(PENDING_MAX + 2);

  logic [PENDING_CNT_W-1:0] pending_cycles;
  logic [      EPOCH_W-1:0] active_epoch;

  assign active_epoch = epoch_r[active_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_commit_pending) begin
      pending_cycles <= '0;
    end else if (pending_cycles <= PENDING_CNT_W'(PENDING_MAX)) begin
      pending_cycles <= pending_cycles + PENDING_CNT_W'(1);
    end
  end

  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // the register unit refuses table writes and commits while pending
  a_write_idle :
  assert property (i_write |-> !o_commit_pending);

  a_commit_idle :
  assert property (i_commit |-> !pending_r);

  a_commit_pulse :
  assert property (i_commit |=> !i_commit);

  // switch at the end of the pulse cycle, new epoch one above the old
  a_switch :
  assert property (i_commit |=> (o_active_bank != $past(o_active_bank)));

  a_epoch_step :
  assert property (i_commit |=> (active_epoch == $past(active_epoch) + EPOCH_W'(1)));

  // completion copies the active bank and its epoch
  a_done_pending :
  assert property (o_commit_done |-> pending_r && !i_bank_busy[old_bank]);

  a_copy :
  assert property (o_commit_done |=> (sig_r[0] == sig_r[1]) && (epoch_r[0] == epoch_r[1]));

  a_idle_epochs_equal :
  assert property (!o_commit_pending |-> (epoch_r[0] == epoch_r[1]));

  // bounded completion
  a_pending_bound :
  assert property (!o_commit_pending || (pending_cycles < PENDING_CNT_W'(PENDING_MAX)));
`endif
  // pragma translate_on

endmodule
