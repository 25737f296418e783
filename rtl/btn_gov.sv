// Iteration governor: per-stream limit from buffer occupancy in four steps.
module btn_gov
  import btn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input gov_cfg_t [NUM_STREAMS-1:0]                i_cfg,
    input logic     [NUM_STREAMS-1:0][BUF_OCC_W-1:0] i_occupancy,
    input logic     [NUM_STREAMS-1:0]                i_core_wait,

    output logic [NUM_STREAMS-1:0][ITER_W-1:0] o_limit
);

  localparam int SUM_W = BUF_OCC_W + 1;

  // STEP STATE
  logic [NUM_STREAMS-1:0][GOV_STEPS-1:0] entered_r;
  logic [NUM_STREAMS-1:0][GOV_STEPS-1:0] entered_nxt;
  logic [NUM_STREAMS-1:0][   ITER_W-1:0] limit_nxt;
  logic [NUM_STREAMS-1:0][   ITER_W-1:0] limit_r;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic [SUM_W-1:0] raised;

      raised = SUM_W'(i_occupancy[s]) + SUM_W'(i_cfg[s].hyst);
      entered_nxt[s] = entered_r[s];
      for (int i = 0; i < GOV_STEPS; i++) begin
        if (i_cfg[s].threshold[i] == '0) begin
          entered_nxt[s][i] = 1'b0;
        end else if (i_core_wait[s] && (i_occupancy[s] >= i_cfg[s].threshold[i])) begin
          entered_nxt[s][i] = 1'b1;
        end else if ((i_occupancy[s] == '0) || (raised < SUM_W'(i_cfg[s].threshold[i]))) begin
          // An empty buffer leaves every step, also one whose threshold is at
          // or below the hysteresis
          entered_nxt[s][i] = 1'b0;
        end
      end
    end
  end

  // SMALLEST ENTERED LIMIT
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      limit_nxt[s] = ITER_W'(MAX_ITER);
      for (int i = 0; i < GOV_STEPS; i++) begin
        if (entered_nxt[s][i] && (i_cfg[s].limit[i] < limit_nxt[s])) begin
          limit_nxt[s] = i_cfg[s].limit[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entered_r <= '0;
      limit_r   <= '{default: ITER_W'(MAX_ITER)};
    end else begin
      entered_r <= entered_nxt;
      limit_r   <= limit_nxt;
    end
  end

  assign o_limit = limit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_checks
    a_limit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_limit[s]) <= MAX_ITER);
    a_full_without_steps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (entered_r[s] == '0) |-> 32'(o_limit[s]) == MAX_ITER);
    a_enter_needs_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((entered_nxt[s] & ~entered_r[s]) != '0) |-> i_core_wait[s]);
  end
`endif

endmodule
