// Accepted frames, coded beats and bank releases of the encoder, kept for the encoder checks.
module btn_enc_record
  import btn_pkg::*;
#(
    parameter int SEQ_W = 5,
    parameter int QUIET = 256,  // quiet cycles in which every closed frame leaves
    localparam int QUIET_W = $clog2(QUIET + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // INFORMATION STREAM AND ABORT
    input logic                  i_tvalid,
    input logic                  i_tready,
    input logic                  i_tlast,
    input logic [TUSER_IN_W-1:0] i_tuser,
    input logic                  i_abort,

    // HEADER LOOKUP
    input mcs_map_t                                 i_map,
    input code_cfg_t [NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,

    // ENCODER EVENTS
    input logic                  i_ref_inc,
    input logic                  i_ref_bank,
    input logic                  i_cw_tvalid,
    input logic                  i_cw_tready,
    input logic                  i_cw_tlast,
    input logic [TUSER_CW_W-1:0] i_cw_tuser,
    input logic                  i_ref_dec,
    input logic                  i_ref_dec_bank,

    // RECORD
    output logic             o_in_frame,
    output logic             o_header,
    output logic             o_good,
    output logic [SEQ_W-1:0] o_hdr_seq,   // good headers
    output logic [SEQ_W-1:0] o_out_seq,   // frames whose last coded beat has left
    output logic             o_drained,   // QUIET quiet cycles in a row

    // RULES OF THE ENCODER
    output logic o_ref_ok,      // a reference exactly at a good header, with its bank
    output logic o_beat_ok,     // a coded beat belongs to the oldest frame not yet sent
    output logic o_release_ok,  // a release exactly after a last coded beat, with its bank
    output logic o_drain_ok     // after a quiet stretch every accepted frame has left
);

  localparam int RECORDS = 1 << SEQ_W;

  // FRAMES ON THE INPUT
  // An abort closes the frame before the beat of its own cycle, so that beat
  // is a header.
  logic in_frame_r;
  logic closing;
  logic accept;

  assign accept   = i_tvalid && i_tready;
  assign closing  = i_abort && in_frame_r;
  assign o_header = accept && (!in_frame_r || closing);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (accept) begin
      in_frame_r <= !i_tlast;
    end else if (closing) begin
      in_frame_r <= 1'b0;
    end
  end

  assign o_in_frame = in_frame_r;

  // HEADER CHECK AS SPECIFIED
  mcs_entry_t hdr_entry;

  assign hdr_entry = i_map[i_tuser[ENTRY_W-1:0]];
  assign o_good = (i_tuser[ENTRY_W] == 1'b1) && hdr_entry.valid
                  && i_code_cfg[hdr_entry.bank][hdr_entry.code].valid;

  // ACCEPTED FRAMES IN ORDER
  logic [RECORDS-1:0][ENTRY_W-1:0] entry_r;
  logic [RECORDS-1:0]              bank_r;
  logic [  SEQ_W-1:0]              hdr_seq_r;
  logic [  SEQ_W-1:0]              out_seq_r;
  logic                            sent;
  logic                            sent_r;
  logic                            sent_bank_r;

  assign sent = i_cw_tvalid && i_cw_tready && i_cw_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_seq_r <= '0;
      out_seq_r <= '0;
      sent_r    <= 1'b0;
    end else begin
      if (o_header && o_good) begin
        hdr_seq_r <= hdr_seq_r + 1'b1;
      end
      if (sent) begin
        out_seq_r <= out_seq_r + 1'b1;
      end
      sent_r <= sent;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_header && o_good) begin
      entry_r[hdr_seq_r] <= i_tuser[ENTRY_W-1:0];
      bank_r[hdr_seq_r]  <= hdr_entry.bank;
    end
    if (sent) begin
      sent_bank_r <= bank_r[out_seq_r];
    end
  end

  assign o_hdr_seq = hdr_seq_r;
  assign o_out_seq = out_seq_r;

  // QUIET STRETCH
  // No frame open on the input, no beat offered and the coded stream ready.
  logic [QUIET_W-1:0] quiet_r;
  logic               quiet;

  assign quiet = !in_frame_r && !i_tvalid && i_cw_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else if (!quiet) begin
      quiet_r <= '0;
    end else if (32'(quiet_r) < QUIET) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  assign o_drained = 32'(quiet_r) == QUIET;

  // RULES
  assign o_ref_ok = (i_ref_inc == (o_header && o_good)) && (!i_ref_inc || (i_ref_bank == hdr_entry.bank));
  assign o_beat_ok = !i_cw_tvalid || ((hdr_seq_r != out_seq_r)
                     && (i_cw_tuser[ENTRY_W:0] == {1'b1, entry_r[out_seq_r]}));
  assign o_release_ok = (i_ref_dec == sent_r) && (!i_ref_dec || (i_ref_dec_bank == sent_bank_r));
  assign o_drain_ok = !o_drained || (out_seq_r == hdr_seq_r);

endmodule
