// Arrival FIFO of one stream: slot numbers with frame descriptors, oldest at the head.
module btn_lbuf_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 16,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push,
    input logic [WIDTH-1:0] i_push_data,

    output logic             o_head_valid,
    output logic [WIDTH-1:0] o_head_data,
    input  logic             i_pop
);

  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      if (i_push) begin
        write_ptr_r <= (32'(write_ptr_r) == DEPTH - 1) ? '0 : write_ptr_r + 1'b1;
      end
      if (i_pop) begin
        read_ptr_r <= (32'(read_ptr_r) == DEPTH - 1) ? '0 : read_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_ptr_r] <= i_push_data;
    end
  end

  assign o_head_valid = count_r != '0;
  assign o_head_data  = entry_r[read_ptr_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (32'(count_r) < DEPTH) || i_pop);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
  a_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid && !i_pop |=> o_head_valid);
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid && !i_pop |=> $stable(
      o_head_data
  ));
`endif

endmodule
