module gec_out_ptr #(
    parameter  int PTR_W    = 8,
    parameter  int BANK_NUM = 4,
    parameter  int ROW_W    = 6,
    parameter  int STEP_NUM = 4,
    localparam int BANK_W   = $clog2(BANK_NUM)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [  STEP_NUM:0]            i_hot,
    input  logic [  STEP_NUM:0][PTR_W-1:0] i_next,
    output logic [   PTR_W-1:0]            o_ptr,
    output logic [BANK_NUM-1:0][ROW_W-1:0] o_row
);

  if (BANK_NUM < 2 || (1 << BANK_W) != BANK_NUM || ROW_W < 1 || ROW_W > PTR_W - BANK_W) begin : g_bad_size
    $error("gec_out_ptr needs a power-of-two BANK_NUM and ROW_W <= PTR_W - log2(BANK_NUM)");
  end

  logic [   PTR_W-1:0]            ptr_r;
  logic [   PTR_W-1:0]            ptr_nxt;
  logic [BANK_NUM-1:0][ROW_W-1:0] row_r;
  logic [BANK_NUM-1:0][ROW_W-1:0] row_nxt;

  // row of bank b for the window that starts at position ptr, low bits only
  function automatic logic [ROW_W-1:0] row_of(logic [PTR_W-1:0] ptr, logic [BANK_W-1:0] bank);
    return ROW_W'(ptr[PTR_W-1:BANK_W] + (PTR_W - BANK_W)'(bank < ptr[BANK_W-1:0]));
  endfunction

  // and-or select among the candidates, because the step arrives late in the
  // cycle while every candidate is ready early
  always_comb begin
    ptr_nxt = '0;
    row_nxt = '0;
    for (int n = 0; n <= STEP_NUM; n++) begin
      ptr_nxt = ptr_nxt | ({PTR_W{i_hot[n]}} & i_next[n]);
      for (int b = 0; b < BANK_NUM; b++) begin
        row_nxt[b] = row_nxt[b] | ({ROW_W{i_hot[n]}} & row_of(i_next[n], BANK_W'(b)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      row_r <= '0;
    end else begin
      ptr_r <= ptr_nxt;
      row_r <= row_nxt;
    end
  end

  assign o_ptr = ptr_r;
  assign o_row = row_r;

`ifndef SYNTHESIS
  a_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(i_hot));

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_row_check
    a_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) row_r[b] == row_of(ptr_r, BANK_W'(b)));
  end
`endif

endmodule
