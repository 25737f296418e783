// Two-bank counter RAM updated by read-modify-write with forwarding.
module btn_stat_rmw #(
    parameter int COUNTERS = 12,
    parameter int INC_W = 12,
    parameter int DEPTH = 16,
    localparam int COUNT_W = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int WORD_W = COUNTERS * COUNT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // BANKS
    input logic i_live,     // bank that counts
    input logic i_snapshot, // the banks swap at the end of this cycle

    // UPDATES, each with the bank that was live in the cycle of its event
    input logic                           i_valid,
    input logic                           i_bank,
    input logic [  ADDR_W-1:0]            i_addr,
    input logic [COUNTERS-1:0][INC_W-1:0] i_inc,

    // READS OF THE FROZEN BANK
    output logic                             o_rd_busy,
    input  logic                             i_rd_en,
    input  logic [  ADDR_W-1:0]              i_rd_addr,
    output logic [COUNTERS-1:0][COUNT_W-1:0] o_rd_data
);

  localparam int BANKS = 2;

  typedef logic [COUNTERS-1:0][COUNT_W-1:0] word_t;

  // STALE FLAGS
  // A set flag makes its word read as zero, so a snapshot clears the new live
  // bank in one cycle without touching the RAM.
  logic  [   BANKS-1:0][DEPTH-1:0] stale_r;

  // PIPELINE
  logic                            b_valid_r;
  logic                            b_bank_r;
  logic                            b_stale_r;
  logic  [  ADDR_W-1:0]            b_addr_r;
  logic  [COUNTERS-1:0][INC_W-1:0] b_inc_r;
  logic                            c_valid_r;
  logic                            c_bank_r;
  logic  [  ADDR_W-1:0]            c_addr_r;
  word_t                           c_word_r;
  logic                            d_valid_r;
  logic                            d_bank_r;
  logic  [  ADDR_W-1:0]            d_addr_r;
  word_t                           d_word_r;
  logic                            a_keep;
  logic                            b_keep;
  logic                            c_keep;
  logic                            forward_c;
  logic                            forward_d;
  word_t                           b_old;
  word_t                           b_sum;
  word_t [   BANKS-1:0]            ram_data;

  // A snapshot drops updates still on their way to the bank that becomes live,
  // because their interval is discarded.
  assign a_keep = i_valid && !(i_snapshot && (i_bank != i_live));
  assign b_keep = b_valid_r && !(i_snapshot && (b_bank_r != i_live));
  assign c_keep = c_valid_r && !(i_snapshot && (c_bank_r != i_live));

  assign forward_c = c_valid_r && (c_bank_r == b_bank_r) && (c_addr_r == b_addr_r);
  assign forward_d = d_valid_r && (d_bank_r == b_bank_r) && (d_addr_r == b_addr_r);

  always_comb begin
    if (forward_c) begin
      b_old = c_word_r;
    end else if (forward_d) begin
      b_old = d_word_r;
    end else if (b_stale_r) begin
      b_old = '0;
    end else begin
      b_old = ram_data[b_bank_r];
    end
    for (int k = 0; k < COUNTERS; k++) begin
      b_sum[k] = b_old[k] + COUNT_W'(b_inc_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      d_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_keep;
      c_valid_r <= b_keep;
      d_valid_r <= c_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    b_bank_r  <= i_bank;
    b_stale_r <= stale_r[i_bank][i_addr];
    b_addr_r  <= i_addr;
    b_inc_r   <= i_inc;
    c_bank_r  <= b_bank_r;
    c_addr_r  <= b_addr_r;
    c_word_r  <= b_sum;
    d_bank_r  <= c_bank_r;
    d_addr_r  <= c_addr_r;
    d_word_r  <= c_word_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '1;
    end else begin
      if (c_keep) begin
        stale_r[c_bank_r][c_addr_r] <= 1'b0;
      end
      if (i_snapshot) begin
        stale_r[!i_live] <= '1;
      end
    end
  end

  // BANK RAMS
  // The live bank's read port serves the updates and the frozen bank's port
  // serves the register reads, so neither waits for the other.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic              wr_en;

    assign rd_en   = (i_valid && (i_bank == 1'(bank))) || (i_rd_en && (i_live != 1'(bank)));
    assign rd_addr = (i_rd_en && (i_live != 1'(bank))) ? i_rd_addr : i_addr;
    assign wr_en   = c_keep && (c_bank_r == 1'(bank));

    btn_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_wr_en(wr_en),
        .i_wr_addr(c_addr_r),
        .i_wr_data(c_word_r),
        .i_rd_en(rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(ram_data[bank])
    );
  end

  // FROZEN BANK READ
  logic rd_bank_r;
  logic rd_stale_r;

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_bank_r  <= !i_live;
      rd_stale_r <= stale_r[!i_live][i_rd_addr];
    end
  end

  assign o_rd_busy = (i_valid && (i_bank != i_live)) || (b_valid_r && (b_bank_r != i_live))
      || (c_valid_r && (c_bank_r != i_live));
  assign o_rd_data = rd_stale_r ? '0 : ram_data[rd_bank_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !o_rd_busy);
  a_no_snapshot_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !i_snapshot);
  a_one_read_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en && i_valid |-> (i_bank == i_live));
  a_snapshot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snapshot |=> !i_snapshot);
`endif

endmodule
