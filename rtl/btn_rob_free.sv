// Free list of reorder buffer numbers, full of every number after reset.
module btn_rob_free #(
    parameter int DEPTH = 72,
    parameter int ID_W = 7,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic               o_valid,
    output logic [   ID_W-1:0] o_id,
    input  logic               i_pop,
    input  logic               i_push,
    input  logic [   ID_W-1:0] i_push_id,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [  DEPTH-1:0][ID_W-1:0] list_r;
  logic [  PTR_W-1:0]           rd_ptr_r;
  logic [  PTR_W-1:0]           wr_ptr_r;
  logic [COUNT_W-1:0]           count_r;

  // POINTERS AND COUNT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= COUNT_W'(DEPTH);
    end else begin
      if (i_pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (i_push && !i_pop) begin
        count_r <= count_r + 1'b1;
      end else if (i_pop && !i_push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        list_r[i] <= ID_W'(i);
      end
    end else if (i_push) begin
      list_r[wr_ptr_r] <= i_push_id;
    end
  end

  assign o_valid = (count_r != '0);
  assign o_id    = list_r[rd_ptr_r];
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (32'(count_r) < DEPTH) || i_pop);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
  a_push_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (32'(i_push_id) < DEPTH));
`endif

endmodule
