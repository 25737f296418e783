// Bank write and commit landing checks of the code table, bound in for simulation.
module btn_ctab_sva
  import btn_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input mcs_map_t [NUM_STREAMS-1:0] i_map_shadow,
    input mcs_map_t [NUM_STREAMS-1:0] i_map_active,
    input logic     [NUM_STREAMS-1:0] i_commit_pending,
    input logic     [NUM_STREAMS-1:0] i_commit_landed,
    input logic     [NUM_STREAMS-1:0] i_in_frame,
    input logic     [NUM_STREAMS-1:0] i_frame_end,
    input logic     [NUM_STREAMS-1:0] i_ref_inc,
    input logic     [NUM_STREAMS-1:0] i_ref_inc_bank,
    input logic                       i_ref_dec,
    input logic                       i_ref_dec_bank,
    input logic                       i_enc_ref_dec,
    input logic                       i_enc_ref_dec_bank,
    input logic     [  NUM_BANKS-1:0] i_bank_write
);

  localparam int COUNT_W = 16;

  // BANK STATE AS SPECIFIED
  logic [NUM_BANKS-1:0][COUNT_W-1:0] held_r;
  logic [NUM_BANKS-1:0]              active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        held_r[b] <= held_r[b]
                   + COUNT_W'(i_ref_inc[0] && (i_ref_inc_bank[0] == 1'(b)))
                   + COUNT_W'(i_ref_inc[1] && (i_ref_inc_bank[1] == 1'(b)))
                   - COUNT_W'(i_ref_dec && (i_ref_dec_bank == 1'(b)))
                   - COUNT_W'(i_enc_ref_dec && (i_enc_ref_dec_bank == 1'(b)));
      end
    end
  end

  always_comb begin
    active = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int e = 0; e < MCS_ENTRIES; e++) begin
        if (i_map_active[s][e].valid) begin
          active[i_map_active[s][e].bank] = 1'b1;
        end
        if (i_commit_pending[s] && i_map_shadow[s][e].valid) begin
          active[i_map_shadow[s][e].bank] = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_write_idle_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bank_write[b] |-> !active[b] && (held_r[b] == '0));
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_commit_at_boundary :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_landed[s] == (i_commit_pending[s] && (!i_in_frame[s] || i_frame_end[s])));

    a_commit_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_landed[s] |=> (i_map_active[s] == $past(
        i_map_shadow[s]
    )));
  end

endmodule
