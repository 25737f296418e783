// Limit range, step entry and step release checks of the governor, bound in for simulation.
module btn_gov_sva
  import btn_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input gov_cfg_t [NUM_STREAMS-1:0]                i_cfg,
    input logic     [NUM_STREAMS-1:0][BUF_OCC_W-1:0] i_occupancy,
    input logic     [NUM_STREAMS-1:0]                i_core_wait,
    input logic     [NUM_STREAMS-1:0][GOV_STEPS-1:0] i_entered,
    input logic     [NUM_STREAMS-1:0][GOV_STEPS-1:0] i_entered_nxt,
    input logic     [NUM_STREAMS-1:0][   ITER_W-1:0] i_limit
);

  localparam int SUM_W = BUF_OCC_W + 1;

  // STEP CONDITIONS
  logic [NUM_STREAMS-1:0] below;
  logic [NUM_STREAMS-1:0] floor_set;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      below[s] = 1'b1;
      floor_set[s] = 1'b1;
      for (int i = 0; i < GOV_STEPS; i++) begin
        if ((i_cfg[s].threshold[i] != '0) && (i_occupancy[s] != '0)
            && (SUM_W'(i_occupancy[s]) + SUM_W'(i_cfg[s].hyst) >= SUM_W'(i_cfg[s].threshold[i]))) begin
          below[s] = 1'b0;
        end
        if (32'(i_cfg[s].limit[i]) < 2) begin
          floor_set[s] = 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_limit_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_limit[s]) <= MAX_ITER);

    a_limit_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) floor_set[s] |=> 32'(i_limit[s]) >= 2);

    a_enter_on_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_entered_nxt[s] & ~i_entered[s]) != '0) |-> i_core_wait[s]);

    a_no_cut_without_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_core_wait[s] && (i_cfg[s] == $past(
        i_cfg[s]
    )) |=> i_limit[s] >= $past(
        i_limit[s]
    ));

    a_limit_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) below[s] |=> 32'(i_limit[s]) == MAX_ITER);
  end

endmodule
