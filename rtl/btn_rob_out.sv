// Two-word egress buffer behind the result RAM read, with an issue credit.
module btn_rob_out #(
    parameter int WIDTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // WORDS FROM THE RAM READ, one cycle after the issue
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_issue_ok,

    // OUTPUT
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             head_valid_r;
  logic [WIDTH-1:0] head_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             pop;
  logic [      1:0] held_after;

  assign pop = head_valid_r & i_ready;

  // A read issued now lands next cycle, when no pop may happen, so the issue
  // is allowed only when at most one word will remain after this cycle.
  assign held_after = 2'(head_valid_r) + 2'(skid_valid_r) + 2'(i_valid) - 2'(pop);
  assign o_issue_ok = (held_after <= 2'd1);

  // HEAD AND SKID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!head_valid_r || pop) begin
        head_valid_r <= skid_valid_r | i_valid;
        skid_valid_r <= skid_valid_r & i_valid;
      end else if (i_valid) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!head_valid_r || pop) begin
      if (skid_valid_r) begin
        head_data_r <= skid_data_r;
      end else if (i_valid) begin
        head_data_r <= i_data;
      end
      if (skid_valid_r && i_valid) begin
        skid_data_r <= i_data;
      end
    end else if (i_valid) begin
      skid_data_r <= i_data;
    end
  end

  assign o_valid = head_valid_r;
  assign o_data  = head_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(head_valid_r && skid_valid_r && !pop));
  logic             stall_r;
  logic [WIDTH-1:0] stall_data_r;

  // A stall of the reset cycle is not carried past a reset of one cycle.
  always_ff @(posedge i_clk) begin
    stall_r      <= i_rst_n & o_valid & ~i_ready;
    stall_data_r <= o_data;
  end

  a_hold_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stall_r |-> o_valid && (o_data == stall_data_r));
  a_skid_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> head_valid_r);
`endif

endmodule
