// Governor with free settings, occupancy and core wait, for the limit proofs.
module btn_gov_formal
  import btn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // FREE PORTS
    input gov_cfg_t [NUM_STREAMS-1:0]                i_cfg,
    input logic     [NUM_STREAMS-1:0][BUF_OCC_W-1:0] i_occupancy,
    input logic     [NUM_STREAMS-1:0]                i_core_wait
);

  localparam int SUM_W = BUF_OCC_W + 1;

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // DEVICE UNDER PROOF
  logic [NUM_STREAMS-1:0][ITER_W-1:0] limit;

  btn_gov u_gov (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(i_cfg),
      .i_occupancy(i_occupancy),
      .i_core_wait(i_core_wait),
      .o_limit(limit)
  );

  // PORTS OF THE LAST TWO CYCLES
  logic                                   seen_r;  // one cycle out of reset seen
  gov_cfg_t [NUM_STREAMS-1:0]             cfg_r;
  gov_cfg_t [NUM_STREAMS-1:0]             cfg_rr;
  logic     [NUM_STREAMS-1:0]             wait_r;
  logic     [NUM_STREAMS-1:0]             below_r;
  logic     [NUM_STREAMS-1:0][ITER_W-1:0] limit_r;
  logic     [NUM_STREAMS-1:0]             below;
  logic     [NUM_STREAMS-1:0]             floor_set;

  // Every enabled step left, by an empty buffer or by occupancy plus hysteresis
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      below[s] = 1'b1;
      floor_set[s] = 1'b1;
      for (int i = 0; i < GOV_STEPS; i++) begin
        if ((i_cfg[s].threshold[i] != '0) && (i_occupancy[s] != '0)
            && (SUM_W'(i_occupancy[s]) + SUM_W'(i_cfg[s].hyst) >= SUM_W'(i_cfg[s].threshold[i]))) begin
          below[s] = 1'b0;
        end
        if (32'(cfg_r[s].limit[i]) < 2) begin
          floor_set[s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else begin
      seen_r <= 1'b1;
    end
    cfg_r   <= i_cfg;
    cfg_rr  <= cfg_r;
    wait_r  <= i_core_wait;
    below_r <= below;
    limit_r <= limit;
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        // the limit is 8 or a step limit of the last cycle, so never above 8,
        // and below 2 only when a step limit below 2 is set
        assert (32'(limit[s]) <= MAX_ITER);
        if (seen_r && floor_set[s]) begin
          assert (32'(limit[s]) >= 2);
        end

        // a step is entered only in a cycle in which the stream waits
        for (int i = 0; i < GOV_STEPS; i++) begin
          if (u_gov.entered_nxt[s][i] && !u_gov.entered_r[s][i]) begin
            assert (i_core_wait[s]);
          end
        end

        // without a wait and with the settings held, the limit never drops
        if (seen_r && !wait_r[s] && (cfg_r[s] == cfg_rr[s])) begin
          assert (limit[s] >= limit_r[s]);
        end

        // empty or below every threshold, every step is left
        if (seen_r && below_r[s]) begin
          assert (32'(limit[s]) == MAX_ITER);
        end
      end
    end
  end

  // HELPER INVARIANTS
`ifndef FORMAL_NO_HELPERS
  // The limit is the smallest limit of the entered steps under the settings
  // of the cycle before.
  always_comb begin
    if (i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic [ITER_W-1:0] smallest;
        smallest = ITER_W'(MAX_ITER);
        for (int i = 0; i < GOV_STEPS; i++) begin
          if (u_gov.entered_r[s][i] && (cfg_r[s].limit[i] < smallest)) begin
            smallest = cfg_r[s].limit[i];
          end
        end
        if (seen_r) begin
          assert (limit[s] == smallest);
        end else begin
          assert (32'(limit[s]) == MAX_ITER);
          assert (u_gov.entered_r[s] == '0);
        end
      end
    end
  end
`endif

  // REACHABILITY
`ifdef FORMAL_COVER
  logic low_step;
  logic low_step_r;  // stream 0 empty with a cutting step at or below the hysteresis

  always_comb begin
    low_step = 1'b0;
    for (int i = 0; i < GOV_STEPS; i++) begin
      if (u_gov.entered_r[0][i] && (i_cfg[0].threshold[i] != '0)
          && (SUM_W'(i_cfg[0].threshold[i]) <= SUM_W'(i_cfg[0].hyst))
          && (32'(i_cfg[0].limit[i]) < MAX_ITER)) begin
        low_step = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    low_step_r <= low_step && (i_occupancy[0] == '0);
  end

  always_comb begin
    if (i_rst_n) begin
      cover (seen_r && (limit[0] == ITER_W'(2)) && !wait_r[0] && (cfg_r[0] == cfg_rr[0]));
      cover (seen_r && (limit_r[1] != ITER_W'(MAX_ITER)) && below_r[1]);
      cover (seen_r && (limit_r[0] != ITER_W'(MAX_ITER)) && low_step_r
             && (32'(limit[0]) == MAX_ITER));
    end
  end
`endif

endmodule
