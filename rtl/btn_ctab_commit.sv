// Active MCS maps, commit landing and per-bank reference counts.
module btn_ctab_commit
  import btn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // COMMIT REQUESTS AND MAPS
    input  logic     [NUM_STREAMS-1:0] i_commit_req,
    input  mcs_map_t [NUM_STREAMS-1:0] i_map_shadow,
    output mcs_map_t [NUM_STREAMS-1:0] o_map_active,
    output logic     [NUM_STREAMS-1:0] o_commit_pending,
    output logic     [NUM_STREAMS-1:0] o_commit_landed,
    input  logic     [NUM_STREAMS-1:0] i_in_frame,
    input  logic     [NUM_STREAMS-1:0] i_frame_end,

    // BANK REFERENCES
    input logic [NUM_STREAMS-1:0] i_ref_inc,
    input logic [NUM_STREAMS-1:0] i_ref_inc_bank,
    input logic                   i_ref_dec,
    input logic                   i_ref_dec_bank,
    input logic                   i_enc_ref_dec,      // encoder release, TRX only
    input logic                   i_enc_ref_dec_bank,

    // BANK STATE
    output logic [NUM_STREAMS-1:0][NUM_BANKS-1:0] o_shadow_names,
    output logic [  NUM_BANKS-1:0]                o_bank_active,
    output logic [  NUM_BANKS-1:0]                o_bank_referenced,
    output logic [  NUM_BANKS-1:0]                o_bank_busy_nxt
);

  localparam int REF_SUM_W = REF_W + 2;
  localparam int REF_MAX = (1 << REF_W) - 1;

  // PENDING AND LANDING
  logic     [NUM_STREAMS-1:0] pending_r;
  logic     [NUM_STREAMS-1:0] pending_nxt;
  logic     [NUM_STREAMS-1:0] land;
  mcs_map_t [NUM_STREAMS-1:0] active_r;
  mcs_map_t [NUM_STREAMS-1:0] active_nxt;

  // A new request in the landing cycle stays pending, so it lands again in a
  // later cycle. The shadow is frozen while pending, so the copy is the same.
  always_comb begin
    land        = pending_r & (~i_in_frame | i_frame_end);
    pending_nxt = i_commit_req | (pending_r & ~land);
    active_nxt  = active_r;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (land[s]) begin
        active_nxt[s] = i_map_shadow[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      active_r  <= '0;
    end else begin
      pending_r <= pending_nxt;
      active_r  <= active_nxt;
    end
  end

  assign o_map_active     = active_r;
  assign o_commit_pending = pending_r;
  assign o_commit_landed  = land;

  // BANKS NAMED BY THE MAPS
  logic [NUM_STREAMS-1:0][NUM_BANKS-1:0] active_names;

  always_comb begin
    active_names   = '0;
    o_shadow_names = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int e = 0; e < MCS_ENTRIES; e++) begin
        if (active_r[s][e].valid) begin
          active_names[s][active_r[s][e].bank] = 1'b1;
        end
        if (i_map_shadow[s][e].valid) begin
          o_shadow_names[s][i_map_shadow[s][e].bank] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_bank_active = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_bank_active = o_bank_active | active_names[s]
                    | (o_shadow_names[s] & {NUM_BANKS{pending_r[s]}});
    end
  end

  // BANK STATE OF THE NEXT CYCLE
  // Valid while no shadow write and no commit request can come in the
  // current cycle, which holds during a code-table register access.
  logic [NUM_STREAMS-1:0][NUM_BANKS-1:0] active_names_nxt;
  logic [  NUM_BANKS-1:0]                active_nxt_banks;

  always_comb begin
    active_names_nxt = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int e = 0; e < MCS_ENTRIES; e++) begin
        if (active_nxt[s][e].valid) begin
          active_names_nxt[s][active_nxt[s][e].bank] = 1'b1;
        end
      end
    end
    active_nxt_banks = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      active_nxt_banks = active_nxt_banks | active_names_nxt[s]
                       | (o_shadow_names[s] & {NUM_BANKS{pending_nxt[s]}});
    end
  end

  // REFERENCE COUNTS
  logic [NUM_BANKS-1:0][    REF_W-1:0] count_r;
  logic [NUM_BANKS-1:0][    REF_W-1:0] count_nxt;
  logic [NUM_BANKS-1:0][REF_SUM_W-1:0] count_up;
  logic [NUM_BANKS-1:0]                dec_hit;
  logic [NUM_BANKS-1:0]                enc_dec_hit;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      count_up[b] = REF_SUM_W'(count_r[b]);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        count_up[b] = count_up[b] + REF_SUM_W'(i_ref_inc[s] && (32'(i_ref_inc_bank[s]) == b));
      end
      dec_hit[b]     = i_ref_dec && (32'(i_ref_dec_bank) == b);
      enc_dec_hit[b] = i_enc_ref_dec && (32'(i_enc_ref_dec_bank) == b);
      count_nxt[b]   = REF_W'(count_up[b] - REF_SUM_W'(dec_hit[b]) - REF_SUM_W'(enc_dec_hit[b]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_referenced[b] = (count_r[b] != '0);
      o_bank_busy_nxt[b]   = active_nxt_banks[b] || (count_nxt[b] != '0);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ref_bounds
    a_ref_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(dec_hit[b]) + 32'(enc_dec_hit[b]) <= 32'(count_r[b]));
    a_ref_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_up[b] <= REF_SUM_W'(REF_MAX));
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_streams
    a_land_only_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_landed[s] |-> pending_r[s]);
    a_shadow_frozen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[s] && !land[s] |=> $stable(
        i_map_shadow[s]
    ));
    a_active_from_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) land[s] |=> (active_r[s] == $past(
        i_map_shadow[s]
    )));
    a_inc_active_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ref_inc[s] |-> o_bank_active[i_ref_inc_bank[s]]);
  end
`endif

endmodule
