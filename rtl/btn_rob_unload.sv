// Completion arbiter over the cores and steering of unload beats to the result RAMs.
module btn_rob_unload
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int NUM_CORES = 8,
    parameter int BUF_W = 7,
    parameter int LATENCY = UNLOAD_LATENCY  // start to first beat, here
) (
    input logic i_clk,
    input logic i_rst_n,

    // UNLOAD BUS
    input  logic         [NUM_CORES-1:0]                      i_done,
    output logic         [NUM_CORES-1:0]                      o_unload_start,
    input  logic         [NUM_CORES-1:0]                      i_unload_valid,
    input  logic         [NUM_CORES-1:0][                1:0] i_unload_beat,
    input  logic         [NUM_CORES-1:0][COLS_PER_BEAT*Z-1:0] i_unload_data,
    input  core_status_t [NUM_CORES-1:0]                      i_unload_status,

    // RESULT BUFFER TAKEN AT EACH START
    input  logic             i_buf_valid,
    input  logic [BUF_W-1:0] i_buf_id,
    output logic             o_buf_take,

    // ONE RESULT RAM PER BEAT
    output logic [UNLOAD_BEATS-1:0]                      o_wr_en,
    output logic [UNLOAD_BEATS-1:0][          BUF_W-1:0] o_wr_buf,
    output logic [UNLOAD_BEATS-1:0][COLS_PER_BEAT*Z-1:0] o_wr_data,

    // RESULT COMPLETE, with the last beat
    output logic                     o_complete,
    output logic         [BUF_W-1:0] o_complete_buf,
    output core_status_t             o_complete_status
);

  localparam int CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int BEAT_W = COLS_PER_BEAT * Z;
  localparam logic [1:0] LAST_BEAT = 2'(UNLOAD_BEATS - 1);

  // BEAT DECODE
  logic [UNLOAD_BEATS-1:0][NUM_CORES-1:0] beat_sel;

  always_comb begin
    for (int b = 0; b < UNLOAD_BEATS; b++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        beat_sel[b][c] = i_unload_valid[c] && (i_unload_beat[c] == 2'(b));
      end
    end
  end

  // ARBITER
  // At most one start a cycle, and every start has its beats exactly LATENCY
  // to LATENCY + 2 cycles later, so the beats of successive starts follow each
  // other and every RAM takes at most one beat a cycle. A core stays out of
  // the choice until its last beat, which keeps one unload per core.
  localparam int AGES = LATENCY + UNLOAD_BEATS;

  logic [NUM_CORES-1:0] busy_r;
  logic [NUM_CORES-1:0] start_r;
  logic [   CORE_W-1:0] rotate_r;
  logic [NUM_CORES-1:0] eligible;
  logic [NUM_CORES-1:0] eligible_upper;
  logic                 grant_valid;
  logic [   CORE_W-1:0] grant_core;
  logic [NUM_CORES-1:0] start_nxt;

  always_comb begin
    eligible = i_done & ~busy_r;
    for (int c = 0; c < NUM_CORES; c++) begin
      eligible_upper[c] = eligible[c] && (c >= int'(rotate_r));
    end

    grant_core = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (eligible[c]) begin
        grant_core = CORE_W'(c);
      end
    end
    if (|eligible_upper) begin
      for (int c = NUM_CORES - 1; c >= 0; c--) begin
        if (eligible_upper[c]) begin
          grant_core = CORE_W'(c);
        end
      end
    end

    grant_valid = i_buf_valid & (|eligible);
    start_nxt = '0;
    start_nxt[grant_core] = grant_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= '0;
      start_r  <= '0;
      rotate_r <= '0;
    end else begin
      busy_r  <= (busy_r | start_nxt) & ~beat_sel[LAST_BEAT];
      start_r <= start_nxt;
      if (grant_valid) begin
        rotate_r <= (32'(grant_core) == NUM_CORES - 1) ? '0 : grant_core + 1'b1;
      end
    end
  end

  assign o_unload_start = start_r;
  assign o_buf_take     = grant_valid;

  // SCHEDULE
  // Entry k holds the start of k cycles ago, with its result buffer.
  logic [AGES-1:0]             sched_valid_r;
  logic [AGES-1:0][CORE_W-1:0] sched_core_r;
  logic [AGES-1:0][ BUF_W-1:0] sched_buf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_valid_r <= '0;
    end else begin
      sched_valid_r <= {sched_valid_r[AGES-2:0], grant_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    sched_core_r <= {sched_core_r[AGES-2:0], grant_core};
    sched_buf_r  <= {sched_buf_r[AGES-2:0], i_buf_id};
  end

  // WRITE STEERING
  always_comb begin
    for (int b = 0; b < UNLOAD_BEATS; b++) begin
      o_wr_en[b]   = |beat_sel[b];
      o_wr_buf[b]  = sched_buf_r[LATENCY+b];
      o_wr_data[b] = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        o_wr_data[b] = o_wr_data[b] | ({BEAT_W{beat_sel[b][c]}} & i_unload_data[c]);
      end
    end

    o_complete_status = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      o_complete_status = o_complete_status |
          ({$bits(core_status_t) {beat_sel[LAST_BEAT][c]}} & i_unload_status[c]);
    end
  end

  assign o_complete     = o_wr_en[LAST_BEAT];
  assign o_complete_buf = o_wr_buf[LAST_BEAT];

  // ASSERTIONS
  if (LATENCY < 1) begin : g_latency_check
    $error("LATENCY must be 1 or more");
  end

`ifndef SYNTHESIS
  logic [UNLOAD_BEATS-1:0][NUM_CORES-1:0] beat_due;

  always_comb begin
    for (int b = 0; b < UNLOAD_BEATS; b++) begin
      beat_due[b] = '0;
      beat_due[b][sched_core_r[LATENCY+b]] = sched_valid_r[LATENCY+b];
    end
  end

  a_start_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_unload_start));
  a_start_done_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start_nxt & ~(i_done & ~busy_r)) == '0);
  a_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_unload_start & ~busy_r) == '0);
  a_buf_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(i_done & ~busy_r)) |-> i_buf_valid);
  a_one_beat_per_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      beat_sel[0]
  ) && $onehot0(
      beat_sel[1]
  ) && $onehot0(
      beat_sel[2]
  ));
  a_beat_from_busy_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_unload_valid & ~busy_r) == '0);
  a_beats_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_sel == beat_due);
`endif

endmodule
