// Headers, frames and buffer writes of one ingress port, kept for the ingress checks.
module btn_ing_record
  import btn_pkg::*;
#(
    parameter int PORT_STREAM = 0,
    parameter int SEQ_W = 4,
    parameter int QUIET = 96,  // quiet cycles in which every closed frame is written
    parameter bit HARQ = 1'b0,
    localparam int QUIET_W = $clog2(QUIET + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LLR STREAM AND ABORT
    input logic                  i_tvalid,
    input logic                  i_tready,
    input logic                  i_tlast,
    input logic [TUSER_IN_W-1:0] i_tuser,
    input logic [    PROC_W-1:0] i_process,  // HARQ process field of TUSER, 0 without HARQ
    input logic                  i_abort,

    // HEADER LOOKUP
    input mcs_map_t                                 i_map,
    input code_cfg_t [NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,

    // PORT EVENTS
    input logic        i_ref_inc,
    input logic        i_ref_bank,
    input logic        i_hdr_err,
    input logic        i_alloc_valid,
    input logic        i_alloc_take,
    input logic        i_wr_valid,
    input logic        i_wr_ready,
    input logic        i_wr_last,
    input frame_desc_t i_wr_desc,

    // HARQ DECISION AND DROP
    input harq_status_t              i_harq_status,
    input logic                      i_harq_drop,
    input logic         [PROC_W-1:0] i_harq_drop_process,

    // RECORD
    output logic             o_in_frame,
    output logic             o_header,
    output logic             o_good,
    output logic             o_closing,
    output logic [SEQ_W-1:0] o_hdr_seq,   // good headers
    output logic [SEQ_W-1:0] o_take_seq,  // slot takes
    output logic [SEQ_W-1:0] o_done_seq,  // frames with their last word written
    output logic             o_drained,   // QUIET quiet cycles in a row

    // RULES OF THE PORT
    output logic o_ref_ok,  // a reference exactly at a good header, with its bank
    output logic o_err_ok,  // a header error exactly at a bad header
    output logic o_take_ok,  // takes follow good headers, at most one behind
    output logic o_open_ok,  // at most four good frames not yet written
    output logic o_desc_ok,  // a write carries the stream, entry, bank and HARQ status of its header
    output logic o_drain_ok,  // after a quiet stretch every good frame is written
    output logic o_drop_ok,  // a drop only in a good frame, with its process, and at every abort of one
    output logic o_drop_err_ok  // the last word has len_err exactly when its frame was dropped
);

  localparam int RECORDS = 1 << SEQ_W;

  // FRAMES ON THE PORT
  // A beat accepted outside a frame is a header, and a frame ends at TLAST or
  // at an abort.
  logic in_frame_r;
  logic good_frame_r;  // the open frame had a good header

  assign o_closing = i_abort && in_frame_r;
  assign o_header  = i_tvalid && i_tready && !in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r   <= 1'b0;
      good_frame_r <= 1'b0;
    end else if (o_closing) begin
      in_frame_r   <= 1'b0;
      good_frame_r <= 1'b0;
    end else if (i_tvalid && i_tready) begin
      in_frame_r <= !i_tlast;
      if (o_header) begin
        good_frame_r <= o_good && !i_tlast;
      end else if (i_tlast) begin
        good_frame_r <= 1'b0;
      end
    end
  end

  assign o_in_frame = in_frame_r;

  // HEADER CHECK AS SPECIFIED
  mcs_entry_t hdr_entry;

  assign hdr_entry = i_map[i_tuser[ENTRY_W-1:0]];
  assign o_good = (i_tuser[ENTRY_W] == 1'(PORT_STREAM)) && hdr_entry.valid
                  && i_code_cfg[hdr_entry.bank][hdr_entry.code].valid;

  // GOOD HEADERS IN ORDER
  logic         [RECORDS-1:0][ENTRY_W-1:0] entry_r;
  logic         [RECORDS-1:0]              bank_r;
  harq_status_t [RECORDS-1:0]              harq_r;
  logic         [RECORDS-1:0]              dropped_r;
  logic         [ PROC_W-1:0]              process_r;  // of the open good frame
  logic         [  SEQ_W-1:0]              hdr_seq_r;
  logic         [  SEQ_W-1:0]              take_seq_r;
  logic         [  SEQ_W-1:0]              done_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_seq_r  <= '0;
      take_seq_r <= '0;
      done_seq_r <= '0;
    end else begin
      if (o_header && o_good) begin
        hdr_seq_r <= hdr_seq_r + 1'b1;
      end
      if (i_alloc_take) begin
        take_seq_r <= take_seq_r + 1'b1;
      end
      if (i_wr_valid && i_wr_ready && i_wr_last) begin
        done_seq_r <= done_seq_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_header && o_good) begin
      entry_r[hdr_seq_r]   <= i_tuser[ENTRY_W-1:0];
      bank_r[hdr_seq_r]    <= hdr_entry.bank;
      harq_r[hdr_seq_r]    <= i_harq_status;
      dropped_r[hdr_seq_r] <= i_harq_drop;
      process_r            <= i_process;
    end else if (i_harq_drop) begin
      dropped_r[SEQ_W'(hdr_seq_r-1'b1)] <= 1'b1;
    end
  end

  assign o_hdr_seq  = hdr_seq_r;
  assign o_take_seq = take_seq_r;
  assign o_done_seq = done_seq_r;

  // QUIET STRETCH
  // No frame open on the port, no beat offered, a slot offered and the
  // buffer ready for a write.
  logic [QUIET_W-1:0] quiet_r;
  logic               quiet;

  assign quiet = !in_frame_r && !i_tvalid && i_alloc_valid && i_wr_ready;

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
  assign o_err_ok = i_hdr_err == (o_header && !o_good);
  assign o_take_ok = (!i_alloc_take || i_alloc_valid) && (SEQ_W'(hdr_seq_r - take_seq_r) <= SEQ_W'(1));
  assign o_open_ok = (SEQ_W'(hdr_seq_r - done_seq_r) <= SEQ_W'(4))
                     && (SEQ_W'(take_seq_r - done_seq_r) <= SEQ_W'(hdr_seq_r - done_seq_r));
  assign o_desc_ok = !i_wr_valid || ((i_wr_desc.stream == 1'(PORT_STREAM))
                     && (i_wr_desc.entry == entry_r[done_seq_r]) && (i_wr_desc.bank == bank_r[done_seq_r])
                     && (i_wr_desc.harq == harq_r[done_seq_r]));
  assign o_drain_ok = !o_drained || ((done_seq_r == hdr_seq_r) && (take_seq_r == hdr_seq_r));

  // HARQ DROP RULES
  // A length error shows on a beat the record does not measure, so it is
  // checked through the len_err flag of the frame's last word.
  logic drop_at_header;
  logic drop_in_frame;

  assign drop_at_header = o_header && o_good && (i_harq_drop_process == i_process);
  assign drop_in_frame  = good_frame_r && (i_harq_drop_process == process_r);

  if (HARQ) begin : g_harq
    assign o_drop_ok = (!i_harq_drop || drop_at_header || drop_in_frame)
                       && (!(o_closing && good_frame_r) || i_harq_drop);
    assign o_drop_err_ok = !(i_wr_valid && i_wr_last)
                           || (i_wr_desc.len_err == dropped_r[done_seq_r]);
  end else begin : g_no_harq
    assign o_drop_ok     = !i_harq_drop && (i_harq_drop_process == '0);
    assign o_drop_err_ok = 1'b1;
  end

endmodule
