// Completion arbiter over the cores and steering of unload beats to the result RAMs.
module btn_rob_unload
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int NUM_CORES = 8,
    parameter int BUF_W = 7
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
  logic                                   first_seen;

  always_comb begin
    for (int b = 0; b < UNLOAD_BEATS; b++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        beat_sel[b][c] = i_unload_valid[c] && (i_unload_beat[c] == 2'(b));
      end
    end
  end

  assign first_seen = |beat_sel[0];

  // ARBITER
  // A start is allowed only once the previous start has shown its first
  // beat, so first beats never coincide and every RAM takes one beat a cycle.
  logic [NUM_CORES-1:0]            busy_r;
  logic [NUM_CORES-1:0]            start_r;
  logic                            first_wait_r;
  logic [   CORE_W-1:0]            rotate_r;
  logic [NUM_CORES-1:0]            eligible;
  logic [NUM_CORES-1:0]            eligible_upper;
  logic                            may_start;
  logic                            grant_valid;
  logic [   CORE_W-1:0]            grant_core;
  logic [NUM_CORES-1:0]            start_nxt;
  logic [NUM_CORES-1:0][BUF_W-1:0] core_buf_r;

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

    may_start = (~first_wait_r | first_seen) & i_buf_valid;
    grant_valid = may_start & (|eligible);
    start_nxt = '0;
    start_nxt[grant_core] = grant_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      start_r      <= '0;
      first_wait_r <= 1'b0;
      rotate_r     <= '0;
    end else begin
      busy_r       <= (busy_r | start_nxt) & ~beat_sel[LAST_BEAT];
      start_r      <= start_nxt;
      first_wait_r <= grant_valid | (first_wait_r & ~first_seen);
      if (grant_valid) begin
        rotate_r <= (32'(grant_core) == NUM_CORES - 1) ? '0 : grant_core + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (start_nxt[c]) begin
        core_buf_r[c] <= i_buf_id;
      end
    end
  end

  assign o_unload_start = start_r;
  assign o_buf_take     = grant_valid;

  // WRITE STEERING
  always_comb begin
    for (int b = 0; b < UNLOAD_BEATS; b++) begin
      o_wr_en[b]   = |beat_sel[b];
      o_wr_buf[b]  = '0;
      o_wr_data[b] = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        o_wr_buf[b]  = o_wr_buf[b] | ({BUF_W{beat_sel[b][c]}} & core_buf_r[c]);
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
`ifndef SYNTHESIS
  logic [NUM_CORES-1:0] started_r;
  logic [          2:0] wait_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r     <= '0;
      wait_cycles_r <= '0;
    end else begin
      started_r <= (started_r | start_r) & ~beat_sel[0];
      if (grant_valid) begin
        wait_cycles_r <= '0;
      end else if (first_wait_r && !first_seen && (wait_cycles_r != 3'd7)) begin
        wait_cycles_r <= wait_cycles_r + 3'd1;
      end
    end
  end

  a_start_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_unload_start));
  a_start_done_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start_nxt & ~(i_done & ~busy_r)) == '0);
  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_unload_start & (started_r | ~busy_r)) == '0);
  a_buf_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|(i_done & ~busy_r)) && !first_wait_r |-> i_buf_valid);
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
  a_first_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (beat_sel[0] & ~started_r) == '0);
  a_first_within_four :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    first_wait_r && (wait_cycles_r >= 3'd4) |-> first_seen);
  a_beat1_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_sel[1] == $past(beat_sel[0]));
  a_beat2_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_sel[2] == $past(beat_sel[1]));
`endif

endmodule
