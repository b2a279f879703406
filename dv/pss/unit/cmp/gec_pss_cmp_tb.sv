// helpers take int arguments and whole signatures and keep only the bits they need
/* verilator lint_off UNUSEDSIGNAL */
module gec_pss_cmp_tb;
  import gec_pss_pkg::*;

  parameter int SIG_NUM = SIG_NUM_MAX;
  parameter int RANDOM_SLOTS = 3000;

  localparam int LAST_OFFSET = SCAN_BYTES - 1;
  localparam int SEG_NUM_FRAME = SCAN_BYTES / SEG_BYTES;

  typedef pss_sig_t [SIG_NUM_MAX-1:0] bank_t;
  typedef logic [VIEW_BYTES-1:0][7:0] view_t;

  logic                                      clk;
  logic                                      rst_n;
  pss_slot_t                                 slot;
  pss_sig_t  [BANK_NUM-1:0][SIG_NUM_MAX-1:0] sig_table;
  pss_hit_t                                  hit;

  gec_pss_cmp #(
      .SIG_NUM(SIG_NUM)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_slot (slot),
      .i_sig  (sig_table),
      .o_hit  (hit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // scoreboard
  pss_hit_t pipe          [ CMP_LAT];
  int       now;
  int       busy_until    [BANK_NUM];
  bit       churn;
  int       checks;
  int       errors;
  int       case_errors;
  int       scanned_slots;
  int       found_slots;
  int       match_bits;
  int       nocase_found;
  int       carry_found;

  // model from the specification
  function automatic logic [7:0] fold(logic [7:0] b, logic nocase);
    if (nocase && (b >= "A") && (b <= "Z")) begin
      return b + 8'd32;
    end
    return b;
  endfunction

  function automatic bit occurs(pss_sig_t sig, pss_slot_t s, int end_offset);
    int n;
    int start;
    int scanned;
    int base;
    logic [7:0] b;
    n = int'(sig.len_m1) + 1;
    start = end_offset - n + 1;
    base = SEG_BYTES * int'(s.seg_idx);
    scanned = base + int'(s.bytes);
    if (!sig.enable) return 0;
    if (start < 0 || start < int'(sig.win_start) || start > int'(sig.win_end)) return 0;
    if (start + n > scanned) return 0;
    for (int i = SIG_BYTES - n; i < SIG_BYTES; i++) begin
      b = s.view[start+i-(SIG_BYTES-n)-base+CARRY_BYTES];
      if (((fold(b, sig.nocase) ^ fold(sig.value[i], sig.nocase)) & sig.mask[i]) != 8'h00) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic pss_hit_t model(pss_slot_t s, bank_t sigs);
    pss_hit_t result;
    int base;
    result = '0;
    base   = SEG_BYTES * int'(s.seg_idx);
    if (!s.scan) return result;
    for (int end_offset = base; end_offset < base + SEG_BYTES; end_offset++) begin
      for (int i = 0; i < SIG_NUM; i++) begin
        if (occurs(sigs[i], s, end_offset)) begin
          result.match[i] = 1'b1;
          if (!result.found) begin
            result.found = 1'b1;
            result.first_pos = POS_IDX_W'(end_offset - base);
            result.first_sig = SIG_IDX_W'(i);
          end
        end
      end
    end
    return result;
  endfunction

  // one clock with the inputs as driven
  task automatic step();
    pss_hit_t expect_in;
    pss_hit_t expect_out;
    expect_in = model(slot, sig_table[slot.bank]);
    @(posedge clk);
    now++;
    if (!rst_n) begin
      expect_out = '0;
      for (int stage = 0; stage < CMP_LAT; stage++) pipe[stage] = '0;
    end else begin
      for (int stage = CMP_LAT - 1; stage > 0; stage--) pipe[stage] = pipe[stage-1];
      pipe[0] = expect_in;
      expect_out = pipe[CMP_LAT-1];
      if (slot.scan) begin
        scanned_slots++;
        if (expect_in.found) found_slots++;
        if (expect_in.found && sig_table[slot.bank][expect_in.first_sig].nocase) nocase_found++;
        if (expect_in.found && slot.seg_idx != 0 &&
            int'(expect_in.first_pos) < int'(sig_table[slot.bank][expect_in.first_sig].len_m1)) begin
          carry_found++;
        end
        match_bits += $countones(expect_in.match);
      end
    end
    @(negedge clk);
    checks++;
    if (hit !== expect_out) begin
      errors++;
      if (errors <= 10) begin
        $display("error: cycle %0d hit match %h found %b pos %0d sig %0d, expected %h %b %0d %0d",
                 now, hit.match, hit.found, hit.first_pos, hit.first_sig, expect_out.match,
                 expect_out.found, expect_out.first_pos, expect_out.first_sig);
      end
    end
  endtask

  // random garbage for a bank that no slot in flight uses
  function automatic pss_sig_t random_sig_bits();
    pss_sig_t sig;
    for (int word = 0; word < ($bits(pss_sig_t) + 31) / 32; word++) begin
      sig = pss_sig_t'({sig, $urandom()});
    end
    return sig;
  endfunction

  task automatic send(pss_slot_t s);
    slot = s;
    if (s.scan) busy_until[s.bank] = now + CMP_LAT;
    if (churn) begin
      for (int bank = 0; bank < BANK_NUM; bank++) begin
        if (now + 1 > busy_until[bank]) begin
          for (int i = 0; i < SIG_NUM_MAX; i++) sig_table[bank][i] = random_sig_bits();
        end
      end
    end
    step();
  endtask

  function automatic view_t random_view(logic [7:0] low, logic [7:0] high);
    view_t view;
    for (int index = 0; index < VIEW_BYTES; index++) begin
      view[index] = 8'($urandom_range(high, low));
    end
    return view;
  endfunction

  task automatic idle();
    pss_slot_t s;
    s = '0;
    s.bank = 1'($urandom());
    s.seg_idx = SEG_IDX_W'($urandom());
    s.bytes = SEG_LEN_W'($urandom_range(SEG_BYTES, 0));
    s.view = random_view(8'h00, 8'hff);
    send(s);
  endtask

  task automatic load_bank(int bank, bank_t sigs);
    while (now + 1 <= busy_until[bank]) idle();
    sig_table[bank] = sigs;
  endtask

  function automatic pss_slot_t make_slot(int bank, int seg, int bytes, view_t view);
    pss_slot_t s;
    s.scan = 1'b1;
    s.bank = 1'(bank);
    s.seg_idx = SEG_IDX_W'(seg);
    s.bytes = SEG_LEN_W'(bytes);
    s.view = view;
    return s;
  endfunction

  // frame byte at an offset, when the view holds it
  function automatic view_t put(view_t view, int seg, int offset, logic [7:0] b);
    int index;
    index = offset - SEG_BYTES * seg + CARRY_BYTES;
    if (index >= 0 && index < VIEW_BYTES) view[index] = b;
    return view;
  endfunction

  // a byte that meets a signature slot, cared bits from the value and a letter in either case
  function automatic logic [7:0] meet(pss_sig_t sig, int index);
    logic [7:0] b;
    b = (sig.value[index] & sig.mask[index]) | (8'($urandom()) & ~sig.mask[index]);
    if (sig.nocase && $urandom_range(1, 0) == 1) begin
      if (b >= "A" && b <= "Z") b = b + 8'd32;
      else if (b >= "a" && b <= "z") b = b - 8'd32;
    end
    return b;
  endfunction

  function automatic view_t plant(view_t view, int seg, pss_sig_t sig, int end_offset);
    int n;
    n = int'(sig.len_m1) + 1;
    for (int i = SIG_BYTES - n; i < SIG_BYTES; i++) begin
      view = put(view, seg, end_offset - (SIG_BYTES - 1 - i), meet(sig, i));
    end
    return view;
  endfunction

  function automatic int clamp(int offset);
    if (offset < 0) return 0;
    if (offset > LAST_OFFSET) return LAST_OFFSET;
    return offset;
  endfunction

  function automatic pss_sig_t exact_sig(int n, logic [7:0] low, logic [7:0] high);
    pss_sig_t sig;
    sig = '0;
    sig.enable = 1'b1;
    sig.len_m1 = SIG_SLOT_W'(n - 1);
    sig.win_end = OFFSET_W'(LAST_OFFSET);
    for (int i = SIG_BYTES - n; i < SIG_BYTES; i++) begin
      sig.value[i] = 8'($urandom_range(high, low));
      sig.mask[i]  = 8'hff;
    end
    return sig;
  endfunction

  // slots below the used ones carry junk that must be ignored
  function automatic pss_sig_t junk_unused(pss_sig_t sig);
    for (int i = 0; i < SIG_BYTES - 1 - int'(sig.len_m1); i++) begin
      sig.value[i] = 8'($urandom());
      sig.mask[i]  = 8'($urandom());
    end
    return sig;
  endfunction

  // directed expectation, checked against the model before the slot is sent
  task automatic expect_case(string name, pss_hit_t model_hit, logic found, int pos, int sig,
                             logic [SIG_NUM_MAX-1:0] match_care, logic [SIG_NUM_MAX-1:0] match);
    if (model_hit.found !== found || (found && (int'(model_hit.first_pos) != pos ||
        int'(model_hit.first_sig) != sig)) || ((model_hit.match ^ match) & match_care) != '0) begin
      case_errors++;
      if (case_errors <= 10) begin
        $display("error: case %s model found %b pos %0d sig %0d match %h, case wants %b %0d %0d %h",
                 name, model_hit.found, model_hit.first_pos, model_hit.first_sig, model_hit.match,
                 found, pos, sig, match);
      end
    end
  endtask

  // every end position, every length, inside and before the frame start
  task automatic test_positions();
    bank_t sigs;
    pss_sig_t target;
    pss_slot_t s;
    view_t view;
    int target_idx;
    int bank;
    int seg;
    int bytes;
    int end_offset;
    logic found;
    for (int n = 1; n <= SIG_BYTES; n++) begin
      for (int i = 0; i < SIG_NUM_MAX; i++) begin
        sigs[i] = junk_unused(exact_sig($urandom_range(SIG_BYTES, 1), 8'h80, 8'hbf));
      end
      target = junk_unused(exact_sig(n, 8'hc0, 8'hff));
      target.nocase = 1'($urandom());
      target_idx = $urandom_range(SIG_NUM - 1, 0);
      sigs[target_idx] = target;
      bank = n % BANK_NUM;
      load_bank(bank, sigs);
      for (int pos = 0; pos < SEG_BYTES; pos++) begin
        for (int pass = 0; pass < 3; pass++) begin
          seg   = (pass == 0) ? 0 : $urandom_range(SEG_NUM_FRAME - 1, 1);
          bytes = SEG_BYTES;
          if (pass == 2) bytes = pos + $urandom_range(1, 0);
          end_offset = SEG_BYTES * seg + pos;
          view = plant(random_view(8'h00, 8'h7f), seg, target, end_offset);
          s = make_slot(bank, seg, bytes, view);
          found = (end_offset >= n - 1) && (pos < bytes);
          expect_case("positions", model(s, sigs), found, pos, target_idx, '0, '0);
          send(s);
        end
      end
    end
  endtask

  // window edges at every segment offset, one occurrence and its suffixes
  task automatic test_window_edges();
    bank_t sigs;
    pss_sig_t pattern;
    pss_slot_t s;
    view_t view;
    logic [SIG_NUM_MAX-1:0] match;
    int bank;
    int n;
    int pos;
    int end_offset;
    int length;
    int start;
    int below;
    int above;
    int first_idx;
    logic found;
    for (int seg = 0; seg < SEG_NUM_FRAME; seg++) begin
      n = $urandom_range(SIG_BYTES, 1);
      case ($urandom_range(
          3, 0
      ))
        0: pos = 0;
        1: pos = SEG_BYTES - 1;
        default: pos = $urandom_range(SEG_BYTES - 1, 0);
      endcase
      if (seg == SEG_NUM_FRAME - 1) pos = SEG_BYTES - 1;
      end_offset = SEG_BYTES * seg + pos;
      // distinct bytes, so that every suffix occurs only at the planted end
      pattern = exact_sig(SIG_BYTES, 8'h80, 8'hff);
      for (int i = 0; i < SIG_BYTES; i++)
      pattern.value[i] = 8'h80 + 8'(8 * i) + 8'($urandom_range(7, 0));
      match = '0;
      found = 1'b0;
      first_idx = 0;
      for (int i = 0; i < SIG_NUM_MAX; i++) begin
        length = $urandom_range(n, 1);
        sigs[i] = pattern;
        sigs[i].len_m1 = SIG_SLOT_W'(length - 1);
        sigs[i] = junk_unused(sigs[i]);
        start = end_offset - length + 1;
        below = $urandom_range(64, 0);
        above = $urandom_range(64, 0);
        case ((i + seg) % 10)
          0:
          {sigs[i].win_start, sigs[i].win_end} = {OFFSET_W'(clamp(start)), OFFSET_W'(clamp(start))};
          1:
          {sigs[i].win_start, sigs[i].win_end} = {
            OFFSET_W'(clamp(start + 1)), OFFSET_W'(LAST_OFFSET)
          };
          2:
          {sigs[i].win_start, sigs[i].win_end} = {
            OFFSET_W'(clamp(start - 1)), OFFSET_W'(clamp(start - 1))
          };
          3: {sigs[i].win_start, sigs[i].win_end} = {OFFSET_W'(0), OFFSET_W'(clamp(start))};
          4: {sigs[i].win_start, sigs[i].win_end} = {OFFSET_W'(0), OFFSET_W'(clamp(start - 1))};
          5:
          {sigs[i].win_start, sigs[i].win_end} = {OFFSET_W'(clamp(start)), OFFSET_W'(LAST_OFFSET)};
          6: {sigs[i].win_start, sigs[i].win_end} = {OFFSET_W'(0), OFFSET_W'(LAST_OFFSET)};
          7:
          {sigs[i].win_start, sigs[i].win_end} = {
            OFFSET_W'(clamp(start + 1)), OFFSET_W'(clamp(start))
          };
          8:
          {sigs[i].win_start, sigs[i].win_end} = {
            OFFSET_W'(clamp(start - below)), OFFSET_W'(clamp(start + above))
          };
          default:
          {sigs[i].win_start, sigs[i].win_end} = {
            OFFSET_W'(clamp(start + 1)), OFFSET_W'(clamp(start + above + 1))
          };
        endcase
        if (i < SIG_NUM && start >= 0 && start >= int'(sigs[i].win_start) &&
            start <= int'(sigs[i].win_end)) begin
          match[i] = 1'b1;
          if (!found) first_idx = i;
          found = 1'b1;
        end
      end
      bank = seg % BANK_NUM;
      load_bank(bank, sigs);
      view = plant(random_view(8'h00, 8'h7f), seg, pattern, end_offset);
      s = make_slot(bank, seg, SEG_BYTES, view);
      expect_case("window edges", model(s, sigs), found, pos, first_idx, '1, match);
      send(s);
    end
  endtask

  // windows that open or close inside a segment, over text that matches everywhere
  task automatic test_window_fill();
    bank_t sigs;
    pss_slot_t s;
    view_t view;
    int bank;
    int length;
    int first_end;
    int seg;
    for (int round = 0; round < 2 * SEG_NUM_FRAME; round++) begin
      seg = round % SEG_NUM_FRAME;
      for (int i = 0; i < SIG_NUM_MAX; i++) begin
        length = $urandom_range(SIG_BYTES, 1);
        sigs[i] = '0;
        sigs[i].enable = 1'b1;
        sigs[i].len_m1 = SIG_SLOT_W'(length - 1);
        sigs[i].value = {SIG_BYTES{8'h78}};
        sigs[i].mask = {SIG_BYTES{8'hff}};
        sigs[i] = junk_unused(sigs[i]);
        first_end = SEG_BYTES * seg + $urandom_range(SEG_BYTES + 8, 0) - 8;
        sigs[i].win_start = OFFSET_W'(clamp(first_end - length + 1));
        case ($urandom_range(
            3, 0
        ))
          0: sigs[i].win_end = OFFSET_W'(LAST_OFFSET);
          1: sigs[i].win_end = sigs[i].win_start;
          default:
          sigs[i].win_end = OFFSET_W'(clamp(int'(sigs[i].win_start) + $urandom_range(80, 0)));
        endcase
        if (i < SIG_NUM_MAX / 4) begin
          sigs[i].win_start = OFFSET_W'(clamp(SEG_BYTES * seg + $urandom_range(SEG_BYTES, 0) - 16));
          sigs[i].win_end = OFFSET_W'(clamp(int'(sigs[i].win_start) + $urandom_range(8, 0)));
        end
      end
      bank = round % BANK_NUM;
      load_bank(bank, sigs);
      view = {VIEW_BYTES{8'h78}};
      s = make_slot(bank, seg,
                    ($urandom_range(3, 0) == 0) ? $urandom_range(SEG_BYTES, 1) : SEG_BYTES, view);
      send(s);
    end
  endtask

  // letters either case, and the neighbours of the letter ranges
  localparam int ALPHA_NUM = 14;
  localparam logic [ALPHA_NUM-1:0][7:0] ALPHA = {
    "@", "A", "M", "Z", "[", "`", "a", "m", "z", "{", 8'hc1, 8'he1, 8'h01, 8'h21
  };

  function automatic logic [7:0] alpha_byte();
    return ALPHA[$urandom_range(ALPHA_NUM-1, 0)];
  endfunction

  task automatic test_nocase();
    bank_t sigs;
    pss_slot_t s;
    view_t view;
    logic [4:0][7:0] sig_byte;
    logic [4:0][7:0] text_byte;
    logic [4:0] sig_nocase;
    logic [4:0] want;
    int bank;

    // directed pairs at one position each
    sig_byte = {"@", "a", "[", "Z", "a"};
    text_byte = {"`", "A", "{", "z", "A"};
    sig_nocase = 5'b11110;
    want = 5'b01010;
    for (int i = 0; i < SIG_NUM_MAX; i++) sigs[i] = '0;
    for (int i = 0; i < 5; i++) begin
      sigs[i] = exact_sig(2, 8'h00, 8'hff);
      sigs[i].value[SIG_BYTES-2] = 8'h2e;
      sigs[i].value[SIG_BYTES-1] = sig_byte[4-i];
      sigs[i].nocase = sig_nocase[4-i];
    end
    load_bank(0, sigs);
    view = {VIEW_BYTES{8'h20}};
    for (int i = 0; i < 5; i++) begin
      view[CARRY_BYTES+10*i]   = 8'h2e;
      view[CARRY_BYTES+10*i+1] = text_byte[4-i];
    end
    s = make_slot(0, 3, SEG_BYTES, view);
    expect_case("nocase pairs", model(s, sigs), 1'b1, 11, 1, SIG_NUM_MAX'(5'b11111), SIG_NUM_MAX'({
                want[0], want[1], want[2], want[3], want[4]}));
    send(s);

    // random short signatures over the same alphabet
    for (int round = 0; round < 400; round++) begin
      if (round % 20 == 0) begin
        bank = (round / 20) % BANK_NUM;
        for (int i = 0; i < SIG_NUM_MAX; i++) begin
          sigs[i] = exact_sig($urandom_range(4, 1), 8'h00, 8'hff);
          for (int j = 0; j < SIG_BYTES; j++) sigs[i].value[j] = alpha_byte();
          sigs[i].nocase = 1'($urandom());
          if ($urandom_range(3, 0) == 0) sigs[i].mask[SIG_BYTES-1] = 8'($urandom());
          sigs[i] = junk_unused(sigs[i]);
        end
        load_bank(bank, sigs);
      end
      for (int index = 0; index < VIEW_BYTES; index++) view[index] = alpha_byte();
      s = make_slot(bank, $urandom_range(SEG_NUM_FRAME - 1, 0), SEG_BYTES, view);
      send(s);
    end
  endtask

  // random tables and slots
  function automatic pss_sig_t random_sig(int seg);
    pss_sig_t sig;
    int length;
    int center;
    length = $urandom_range(SIG_BYTES, 1);
    if ($urandom_range(2, 0) == 0) length = $urandom_range(3, 1);
    sig = exact_sig(length, 8'h00, 8'hff);
    for (int i = 0; i < SIG_BYTES; i++) begin
      if ($urandom_range(1, 0) == 0) sig.value[i] = alpha_byte();
      case ($urandom_range(
          5, 0
      ))
        0: sig.mask[i] = 8'($urandom());
        1: sig.mask[i] = 8'hdf;
        default: sig.mask[i] = 8'hff;
      endcase
    end
    sig.enable = $urandom_range(7, 0) != 0;
    sig.nocase = 1'($urandom());
    center = SEG_BYTES * seg + $urandom_range(3 * SEG_BYTES, 0) - SEG_BYTES;
    case ($urandom_range(
        4, 0
    ))
      0: {sig.win_start, sig.win_end} = {OFFSET_W'(0), OFFSET_W'(LAST_OFFSET)};
      1: {sig.win_start, sig.win_end} = {OFFSET_W'($urandom()), OFFSET_W'($urandom())};
      default: begin
        sig.win_start = OFFSET_W'(clamp(center - $urandom_range(40, 0)));
        sig.win_end   = OFFSET_W'(clamp(center + $urandom_range(40, 0)));
      end
    endcase
    return junk_unused(sig);
  endfunction

  task automatic test_random(int slots, bit with_reset);
    bank_t sigs[BANK_NUM];
    int bank_seg[BANK_NUM];
    pss_slot_t s;
    view_t view;
    int bank;
    int seg;
    int bytes;
    int sig;
    for (int bank_idx = 0; bank_idx < BANK_NUM; bank_idx++) bank_seg[bank_idx] = 0;
    for (int round = 0; round < slots; round++) begin
      if (round % 50 == 0) begin
        bank = (round / 50) % BANK_NUM;
        bank_seg[bank] = $urandom_range(SEG_NUM_FRAME - 1, 0);
        if ($urandom_range(3, 0) == 0) bank_seg[bank] = 0;
        for (int i = 0; i < SIG_NUM_MAX; i++) sigs[bank][i] = random_sig(bank_seg[bank]);
        load_bank(bank, sigs[bank]);
      end
      bank = $urandom_range(BANK_NUM - 1, 0);
      seg  = bank_seg[bank] + $urandom_range(2, 0) - 1;
      if (seg < 0 || seg >= SEG_NUM_FRAME) seg = bank_seg[bank];
      bytes = ($urandom_range(3, 0) == 0) ? $urandom_range(SEG_BYTES, 1) : SEG_BYTES;
      view  = ($urandom_range(1, 0) == 0) ? random_view(8'h00, 8'hff) : random_view(8'h41, 8'h42);
      for (int plants = $urandom_range(3, 0); plants > 0; plants--) begin
        sig = $urandom_range(SIG_NUM_MAX - 1, 0);
        view = plant(view, seg, sigs[bank][sig],
                     SEG_BYTES * seg + $urandom_range(SEG_BYTES + 4, 0) - 4);
      end
      s = make_slot(bank, seg, bytes, view);
      s.scan = $urandom_range(9, 0) != 0;
      if (with_reset && $urandom_range(199, 0) == 0) rst_n = 1'b0;
      send(s);
      rst_n = 1'b1;
    end
  endtask

  // one bank in use while the other changes every cycle
  task automatic test_churn();
    bank_t sigs;
    pss_slot_t s;
    view_t view;
    int seg;
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      seg = $urandom_range(SEG_NUM_FRAME - 1, 0);
      for (int i = 0; i < SIG_NUM_MAX; i++) sigs[i] = random_sig(seg);
      churn = 1'b0;
      load_bank(bank, sigs);
      churn = 1'b1;
      for (int round = 0; round < 300; round++) begin
        view = random_view(8'h41, 8'h42);
        view = plant(
            view,
            seg,
            sigs[$urandom_range(
                SIG_NUM-1, 0
            )],
            SEG_BYTES * seg + $urandom_range(
                SEG_BYTES - 1, 0)
        );
        s = make_slot(bank, seg, SEG_BYTES, view);
        s.scan = $urandom_range(9, 0) != 0;
        send(s);
      end
      churn = 1'b0;
    end
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    now = 0;
    churn = 1'b0;
    checks = 0;
    errors = 0;
    case_errors = 0;
    scanned_slots = 0;
    found_slots = 0;
    match_bits = 0;
    nocase_found = 0;
    carry_found = 0;
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      busy_until[bank] = 0;
      for (int i = 0; i < SIG_NUM_MAX; i++) sig_table[bank][i] = random_sig_bits();
    end
    for (int stage = 0; stage < CMP_LAT; stage++) pipe[stage] = '0;

    rst_n = 1'b0;
    slot  = '0;
    @(negedge clk);
    for (int cycle = 0; cycle < 4; cycle++) idle();
    rst_n = 1'b1;

    test_positions();
    test_window_edges();
    test_window_fill();
    test_nocase();
    test_churn();
    test_random(RANDOM_SLOTS, 1'b1);
    for (int cycle = 0; cycle < CMP_LAT + 1; cycle++) idle();

    $display(
        "gec_pss_cmp_tb SIG_NUM=%0d seed=%0d: %0d checks, %0d scanned, %0d found, %0d match bits, %0d case-insensitive first matches, %0d first matches across the carry, %0d errors, %0d case errors",
        SIG_NUM, seed, checks, scanned_slots, found_slots, match_bits, nocase_found, carry_found,
        errors, case_errors);

    // a run that found too little has not tested the compare
    if (found_slots < scanned_slots / 4 || nocase_found < 100 || carry_found < 100) begin
      $display("error: too few matches to test the compare");
      errors++;
    end
    if (errors == 0 && case_errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
