// Encoder back-substitution over the staircase, two parity columns a stage.
module btn_enc_par
  import btn_pkg::*;
  import btn_enc_pkg::*;
#(
    parameter int Z = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // ROW SUMS AND STAIRCASE SHIFTS
    input  logic                                   i_sum_valid,
    output logic                                   o_sum_ready,
    input  logic       [MAX_ROWS-1:0][      Z-1:0] i_sum,
    input  enc_frame_t                             i_sum_frame,
    input  logic       [MAX_ROWS-1:0][SHIFT_W-1:0] i_diag,
    input  logic       [MAX_ROWS-1:0][SHIFT_W-1:0] i_sub,

    // PARITY COLUMNS
    output logic                             o_par_valid,
    input  logic                             i_par_ready,
    output logic       [MAX_ROWS-1:0][Z-1:0] o_parity,
    output enc_frame_t                       o_par_frame
);

  localparam int Z_SHIFT = $clog2(Z);
  localparam int ROWS_PER_STAGE = 2;
  localparam int STAGES = MAX_ROWS / ROWS_PER_STAGE;

  typedef logic [MAX_ROWS-1:0][Z-1:0] columns_t;
  typedef logic [MAX_ROWS-1:0][Z_SHIFT-1:0] amounts_t;

  function automatic logic [Z-1:0] rotate(input logic [Z-1:0] value,
                                          input logic [Z_SHIFT-1:0] shift);
    return Z'({value, value} >> shift);
  endfunction

  // SUM STAGE
  // Stages move only into an empty stage. Frames are at least two cycles
  // apart, so this costs no throughput and keeps every ready local.
  logic                  t_valid_r;
  columns_t              t_sum_r;
  amounts_t              t_diag_r;
  amounts_t              t_sub_r;
  enc_frame_t            t_frame_r;
  logic       [STAGES:0] valid_r;
  logic       [STAGES:0] go;
  logic                  t_go;

  assign o_sum_ready = !t_valid_r;
  assign t_go        = t_valid_r && !valid_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_valid_r <= 1'b0;
    end else begin
      t_valid_r <= (t_valid_r && !t_go) || i_sum_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum_valid) begin
      t_sum_r   <= i_sum;
      t_frame_r <= i_sum_frame;
      for (int r = 0; r < MAX_ROWS; r++) begin
        t_diag_r[r] <= i_diag[r][Z_SHIFT-1:0];
        t_sub_r[r]  <= i_sub[r][Z_SHIFT-1:0];
      end
    end
  end

  // DIAGONAL INVERSE
  // Column j is p_j = t_j ^ rot(p_(j-1), d_j) with t_j = rot(s_j, -h_jj) and
  // d_j = h_(j,j-1) - h_jj. Rows at or above M are cleared here.
  columns_t   stage_v_r    [STAGES+1];
  amounts_t   stage_d_r    [STAGES+1];
  enc_frame_t stage_frame_r[STAGES+1];
  columns_t   first_v;
  amounts_t   first_d;

  always_comb begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      first_v[r] = '0;
      first_d[r] = t_sub_r[r] - t_diag_r[r];
      if (32'(r) < 32'(t_frame_r.rows)) begin
        first_v[r] = rotate(t_sum_r[r], Z_SHIFT'(0) - t_diag_r[r]);
      end
    end
  end

  // CHAIN STAGES
  columns_t chain_v[1:STAGES];

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_chain
    always_comb begin
      chain_v[stage] = stage_v_r[stage-1];
      for (int j = 0; j < ROWS_PER_STAGE; j++) begin
        int r;
        r = (stage - 1) * ROWS_PER_STAGE + j;
        if (r > 0 && 32'(r) < 32'(stage_frame_r[stage-1].rows)) begin
          chain_v[stage][r] = chain_v[stage][r] ^
              rotate(chain_v[stage][r-1], stage_d_r[stage-1][r]);
        end
      end
    end
  end

  always_comb begin
    for (int stage = 0; stage <= STAGES; stage++) begin
      if (stage == STAGES) begin
        go[stage] = valid_r[stage] && i_par_ready;
      end else begin
        go[stage] = valid_r[stage] && !valid_r[stage+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r[0] <= (valid_r[0] && !go[0]) || t_go;
      for (int stage = 1; stage <= STAGES; stage++) begin
        valid_r[stage] <= (valid_r[stage] && !go[stage]) || go[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (t_go) begin
      stage_v_r[0]     <= first_v;
      stage_d_r[0]     <= first_d;
      stage_frame_r[0] <= t_frame_r;
    end
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (go[stage-1]) begin
        stage_v_r[stage]     <= chain_v[stage];
        stage_d_r[stage]     <= stage_d_r[stage-1];
        stage_frame_r[stage] <= stage_frame_r[stage-1];
      end
    end
  end

  assign o_par_valid = valid_r[STAGES];
  assign o_parity    = stage_v_r[STAGES];
  assign o_par_frame = stage_frame_r[STAGES];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sum_into_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid |-> !t_valid_r);
  a_parity_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_par_valid && !i_par_ready |=> o_par_valid && $stable(
      o_parity
  ));
`endif

endmodule
