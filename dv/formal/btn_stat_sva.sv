// Lost-update checks of one counter read-modify-write unit, bound in for simulation.
module btn_stat_sva #(
    parameter  int COUNTERS = 12,
    parameter  int INC_W    = 12,
    parameter  int DEPTH    = 16,
    localparam int COUNT_W  = 32,
    localparam int ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_live,
    input logic                             i_snapshot,
    input logic                             i_valid,
    input logic                             i_bank,
    input logic [  ADDR_W-1:0]              i_addr,
    input logic [COUNTERS-1:0][  INC_W-1:0] i_inc,
    input logic                             i_rd_en,
    input logic [  ADDR_W-1:0]              i_rd_addr,
    input logic [COUNTERS-1:0][COUNT_W-1:0] i_rd_data,
    input logic                             i_b_valid,
    input logic                             i_b_bank,
    input logic [  ADDR_W-1:0]              i_b_addr,
    input logic [COUNTERS-1:0][  INC_W-1:0] i_b_inc,
    input logic [COUNTERS-1:0][COUNT_W-1:0] i_b_old
);

  localparam int BANKS = 2;

  typedef logic [COUNTERS-1:0][COUNT_W-1:0] word_t;

  function automatic word_t add(input word_t word, input logic [COUNTERS-1:0][INC_W-1:0] inc);
    word_t sum;
    for (int k = 0; k < COUNTERS; k++) begin
      sum[k] = word[k] + COUNT_W'(inc[k]);
    end
    return sum;
  endfunction

  // SHADOW COUNTS
  // Every offered update counts, except one that a snapshot drops on its way
  // to the bank being cleared.
  word_t shadow_r[BANKS][DEPTH];
  logic  kept;

  assign kept = i_valid && !(i_snapshot && (i_bank != i_live));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int a = 0; a < DEPTH; a++) begin
          shadow_r[b][a] <= '0;
        end
      end
    end else begin
      if (kept) begin
        shadow_r[i_bank][i_addr] <= add(shadow_r[i_bank][i_addr], i_inc);
      end
      if (i_snapshot) begin
        for (int a = 0; a < DEPTH; a++) begin
          shadow_r[!i_live][a] <= '0;
        end
      end
    end
  end

  // READ OF THE FROZEN BANK
  logic  read_r;
  word_t read_expected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_rd_en;
    end
    read_expected_r <= shadow_r[!i_live][i_rd_addr];
  end

  // ASSERTIONS
  a_update_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> add(
      i_b_old, i_b_inc
  ) == shadow_r[i_b_bank][i_b_addr]);

  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> i_rd_data == read_expected_r);

endmodule
