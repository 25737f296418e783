// Cover properties on the ports of btn_top for the coverage report.
module btn_cov_top
  import btn_pkg::*;
#(
    parameter int NUM_PORTS = 1,
    parameter int KEEP_W = 32
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic           [NUM_PORTS-1:0] i_llr_tvalid,
    input logic           [NUM_PORTS-1:0] i_llr_tready,
    input logic           [NUM_PORTS-1:0] i_llr_tlast,
    input logic                           i_out_tvalid,
    input logic                           i_out_tready,
    input logic           [   KEEP_W-1:0] i_out_tkeep,
    input logic                           i_out_tlast,
    input egress_status_t                 i_out_tuser
);

  localparam int STALL_CYCLES = 150;
  localparam int GAP_MAX = 11;
  localparam int ITER_CAP = 8;
  localparam int STALL_W = $clog2(STALL_CYCLES + 1);
  localparam int GAP_W = $clog2(GAP_MAX + 2);

  logic                            out_end;
  logic [  STALL_W-1:0]            stall_r;
  logic [NUM_PORTS-1:0]            llr_beat;
  logic [NUM_PORTS-1:0]            between_r;  // after a TLAST, before the next beat
  logic [NUM_PORTS-1:0][GAP_W-1:0] gap_r;
  logic [NUM_PORTS-1:0]            short_gap;

  assign out_end  = i_out_tvalid && i_out_tready && i_out_tlast;
  assign llr_beat = i_llr_tvalid & i_llr_tready;

  // EGRESS STALL LENGTH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_out_tvalid || i_out_tready) begin
      stall_r <= '0;
    end else if (stall_r != STALL_W'(STALL_CYCLES)) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  // IDLE CYCLES BETWEEN LLR FRAMES
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n || llr_beat[p]) begin
        between_r[p] <= i_rst_n && i_llr_tlast[p];
        gap_r[p]     <= '0;
      end else if (between_r[p] && !i_llr_tvalid[p] && gap_r[p] != GAP_W'(GAP_MAX + 1)) begin
        gap_r[p] <= gap_r[p] + 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gap
    assign short_gap[p] = llr_beat[p] && between_r[p] && gap_r[p] != '0 &&
        gap_r[p] <= GAP_W'(GAP_MAX);
  end

  // COVER PROPERTIES
  cov_stop_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_end && i_out_tuser.parity_ok && !i_out_tuser.gov_cut &&
      i_out_tuser.iterations < ITER_W'(ITER_CAP));

  cov_run_to_cap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_end && !i_out_tuser.gov_cut && i_out_tuser.iterations == ITER_W'(ITER_CAP));

  cov_parity_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_end && !i_out_tuser.parity_ok && !i_out_tuser.gov_cut);

  cov_egress_stall_150 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stall_r == STALL_W'(STALL_CYCLES));

  cov_partial_last_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) out_end && !(&i_out_tkeep));

  cov_llr_frame_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |short_gap);

endmodule
