// HARQ process state and soft combining of receive words on their way to the LLR buffer.
module btn_harq
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int LBUF_SLOTS = 16,
    localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS),
    localparam int WORD_W = COLS_PER_WORD * Z * LLR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // DECISION AT HEADER ACCEPTANCE
    input  logic         i_hdr_valid,   // first beat with a good header accepted this cycle
    input  harq_hdr_t    i_hdr,
    output harq_status_t o_hdr_status,  // combinational from i_hdr and the state
    output logic         o_miss,        // i_hdr_valid and the decision is a miss

    // INVALIDATION
    input  logic                  i_drop,            // length error or abort of this frame
    input  logic [    PROC_W-1:0] i_drop_process,
    input  logic [HARQ_PROCS-1:0] i_flush,           // HARQ_FLUSH write, access cycle
    input  logic                  i_bank_open,       // CT_WSEL opened a bank, completion cycle
    input  logic                  i_bank_open_bank,
    output logic [HARQ_PROCS-1:0] o_valid,           // to HARQ_VALID

    // WORDS FROM THE INGRESS
    input  logic                          i_wr_valid,
    output logic                          o_wr_ready,
    input  logic        [LBUF_SLOT_W-1:0] i_wr_slot,
    input  logic        [            2:0] i_wr_word,
    input  logic        [     WORD_W-1:0] i_wr_data,
    input  logic                          i_wr_last,
    input  frame_desc_t                   i_wr_desc,   // on every word, .harq fixed per frame

    // WORDS TO THE LLR BUFFER
    output logic                          o_wr_valid,
    input  logic                          i_wr_ready,
    output logic        [LBUF_SLOT_W-1:0] o_wr_slot,
    output logic        [            2:0] o_wr_word,
    output logic        [     WORD_W-1:0] o_wr_data,
    output logic                          o_wr_last,
    output frame_desc_t                   o_wr_desc
);

  localparam int WORD_LLRS = COLS_PER_WORD * Z;
  localparam int DEPTH = HARQ_PROCS * WORDS_PER_FRAME;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int SUM_W = LLR_W + 1;
  localparam logic [TX_COUNT_W-1:0] TX_COUNT_MAX = '1;
  localparam logic [2:0] LAST_WORD = 3'(WORDS_PER_FRAME - 1);

  // ARITHMETIC
  function automatic logic [LLR_W-1:0] add_saturate(input logic [LLR_W-1:0] stored,
                                                    input logic [LLR_W-1:0] fresh);
    logic signed [SUM_W-1:0] sum;
    sum = $signed({stored[LLR_W-1], stored}) + $signed({fresh[LLR_W-1], fresh});
    if (sum > SUM_W'(LLR_MAX)) begin
      return LLR_W'(LLR_MAX);
    end else if (sum < -SUM_W'(LLR_MAX)) begin
      return LLR_W'(-LLR_MAX);
    end
    return sum[LLR_W-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] word_address(input logic [PROC_W-1:0] harq_process,
                                                     input logic [2:0] word);
    return ADDR_W'(harq_process) * ADDR_W'(WORDS_PER_FRAME) + ADDR_W'(word);
  endfunction

  // PROCESS STATE
  logic [HARQ_PROCS-1:0]                 valid_r;
  logic [HARQ_PROCS-1:0]                 bank_r;
  logic [HARQ_PROCS-1:0][    CODE_W-1:0] code_r;
  logic [HARQ_PROCS-1:0][ SHORTEN_W-1:0] shorten_r;
  logic [HARQ_PROCS-1:0][TX_COUNT_W-1:0] count_r;
  logic [HARQ_PROCS-1:0]                 valid_nxt;
  logic [HARQ_PROCS-1:0]                 bank_nxt;
  logic [HARQ_PROCS-1:0][    CODE_W-1:0] code_nxt;
  logic [HARQ_PROCS-1:0][ SHORTEN_W-1:0] shorten_nxt;
  logic [HARQ_PROCS-1:0][TX_COUNT_W-1:0] count_nxt;

  // DECISION
  logic                                  hdr_match;
  logic                                  hdr_combined;
  logic [TX_COUNT_W-1:0]                 hdr_count;

  assign hdr_match = valid_r[i_hdr.process] && (bank_r[i_hdr.process] == i_hdr.bank)
      && (code_r[i_hdr.process] == i_hdr.code) && (shorten_r[i_hdr.process] == i_hdr.shorten);
  assign hdr_combined = i_hdr.retx && hdr_match;

  always_comb begin
    if (!hdr_combined) begin
      hdr_count = TX_COUNT_W'(1);
    end else if (count_r[i_hdr.process] == TX_COUNT_MAX) begin
      hdr_count = TX_COUNT_MAX;
    end else begin
      hdr_count = count_r[i_hdr.process] + 1'b1;
    end
  end

  assign o_hdr_status = '{
          tx_count: hdr_count,
          miss: i_hdr.retx && !hdr_match,
          combined: hdr_combined,
          process: i_hdr.process
      };
  assign o_miss = i_hdr_valid && o_hdr_status.miss;

  // STATE UPDATE
  // The decision of this cycle goes first, and the bank open then compares
  // against the bank it leaves behind.
  always_comb begin
    valid_nxt   = valid_r;
    bank_nxt    = bank_r;
    code_nxt    = code_r;
    shorten_nxt = shorten_r;
    count_nxt   = count_r;

    if (i_hdr_valid) begin
      valid_nxt[i_hdr.process]   = 1'b1;
      bank_nxt[i_hdr.process]    = i_hdr.bank;
      code_nxt[i_hdr.process]    = i_hdr.code;
      shorten_nxt[i_hdr.process] = i_hdr.shorten;
      count_nxt[i_hdr.process]   = hdr_count;
    end

    valid_nxt = valid_nxt & ~i_flush;
    if (i_drop) begin
      valid_nxt[i_drop_process] = 1'b0;
    end
    if (i_bank_open) begin
      valid_nxt = valid_nxt & ~(i_bank_open_bank ? bank_nxt : ~bank_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      bank_r    <= '0;
      code_r    <= '0;
      shorten_r <= '0;
      count_r   <= '0;
    end else begin
      valid_r   <= valid_nxt;
      bank_r    <= bank_nxt;
      code_r    <= code_nxt;
      shorten_r <= shorten_nxt;
      count_r   <= count_nxt;
    end
  end

  assign o_valid = valid_r;

  // WORD PIPELINE
  // Every stage moves together when the output register is empty or taken.
  // A holds the RAM read address, B meets the read data and C is the output
  // and the RAM write source.
  logic                          advance;

  logic                          a_valid_r;
  logic        [LBUF_SLOT_W-1:0] a_slot_r;
  logic        [            2:0] a_word_r;
  logic        [     WORD_W-1:0] a_data_r;
  logic                          a_last_r;
  frame_desc_t                   a_desc_r;
  logic        [     ADDR_W-1:0] a_addr_r;

  logic                          b_valid_r;
  logic                          b_first_r;  // read data of the word is on the RAM output
  logic        [LBUF_SLOT_W-1:0] b_slot_r;
  logic        [            2:0] b_word_r;
  logic        [     WORD_W-1:0] b_data_r;
  logic                          b_last_r;
  frame_desc_t                   b_desc_r;
  logic        [     ADDR_W-1:0] b_addr_r;
  logic        [     WORD_W-1:0] b_sum;
  logic        [     WORD_W-1:0] b_value;

  logic                          c_valid_r;
  logic                          c_write_r;
  logic        [LBUF_SLOT_W-1:0] c_slot_r;
  logic        [            2:0] c_word_r;
  logic        [     WORD_W-1:0] c_data_r;
  logic                          c_last_r;
  frame_desc_t                   c_desc_r;
  logic        [     ADDR_W-1:0] c_addr_r;

  logic                          rd_en;
  logic        [     WORD_W-1:0] rd_data;

  assign advance    = !c_valid_r || i_wr_ready;
  assign o_wr_ready = advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      b_first_r <= 1'b0;
      c_valid_r <= 1'b0;
      c_write_r <= 1'b0;
    end else begin
      if (advance) begin
        a_valid_r <= i_wr_valid;
        b_valid_r <= a_valid_r;
        c_valid_r <= b_valid_r;
      end
      b_first_r <= advance;
      c_write_r <= advance && b_valid_r;
    end
  end

  // A: INPUT
  always_ff @(posedge i_clk) begin
    if (advance && i_wr_valid) begin
      a_slot_r <= i_wr_slot;
      a_word_r <= i_wr_word;
      a_data_r <= i_wr_data;
      a_last_r <= i_wr_last;
      a_desc_r <= i_wr_desc;
      a_addr_r <= word_address(i_wr_desc.harq.process, i_wr_word);
    end
  end

  // B: COMBINE
  // The RAM output holds the word's stored LLRs only in its first cycle in B,
  // because A reads again in every cycle. A stalled word therefore keeps the
  // combined value in its own data register.
  always_comb begin
    for (int llr = 0; llr < WORD_LLRS; llr++) begin
      b_sum[llr*LLR_W+:LLR_W] = add_saturate(rd_data[llr*LLR_W+:LLR_W], b_data_r[llr*LLR_W+:LLR_W]);
    end
  end

  assign b_value = (b_first_r && b_desc_r.harq.combined) ? b_sum : b_data_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      if (a_valid_r) begin
        b_slot_r <= a_slot_r;
        b_word_r <= a_word_r;
        b_data_r <= a_data_r;
        b_last_r <= a_last_r;
        b_desc_r <= a_desc_r;
        b_addr_r <= a_addr_r;
      end
    end else begin
      b_data_r <= b_value;
    end
  end

  // C: OUTPUT AND WRITE
  always_ff @(posedge i_clk) begin
    if (advance && b_valid_r) begin
      c_slot_r <= b_slot_r;
      c_word_r <= b_word_r;
      c_data_r <= b_value;
      c_last_r <= b_last_r;
      c_desc_r <= b_desc_r;
      c_addr_r <= b_addr_r;
    end
  end

  assign o_wr_valid = c_valid_r;
  assign o_wr_slot = c_slot_r;
  assign o_wr_word = c_word_r;
  assign o_wr_data = c_data_r;
  assign o_wr_last = c_last_r;
  assign o_wr_desc = c_desc_r;

  // STORED LLRS
  // There is no forwarding. An address comes back at the earliest five words
  // after its last use, and by then the older word has been written from C.
  assign rd_en = a_valid_r && a_desc_r.harq.combined;

  btn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (c_write_r),
      .i_wr_addr(c_addr_r),
      .i_wr_data(c_data_r),
      .i_rd_en  (rd_en),
      .i_rd_addr(a_addr_r),
      .o_rd_data(rd_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int DECIDED_DEPTH = 8;
  localparam int DECIDED_W = $clog2(DECIDED_DEPTH);

  // Input framing
  logic         [            2:0] in_word_r;
  harq_status_t                   in_harq_r;
  logic         [LBUF_SLOT_W-1:0] in_slot_r;
  logic                           in_take;

  assign in_take = i_wr_valid && o_wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_word_r <= '0;
    end else if (in_take) begin
      in_word_r <= i_wr_last ? '0 : in_word_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take && (i_wr_word == '0)) begin
      in_harq_r <= i_wr_desc.harq;
      in_slot_r <= i_wr_slot;
    end
  end

  // Decisions waiting for their first word
  harq_status_t [DECIDED_DEPTH-1:0] decided_r;
  logic         [    DECIDED_W-1:0] decided_head_r;
  logic         [    DECIDED_W-1:0] decided_tail_r;
  logic         [      DECIDED_W:0] decided_count_r;
  logic                             decided_pop;

  assign decided_pop = in_take && (i_wr_word == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_head_r  <= '0;
      decided_tail_r  <= '0;
      decided_count_r <= '0;
    end else begin
      if (i_hdr_valid) begin
        decided_r[decided_tail_r] <= o_hdr_status;
        decided_tail_r <= decided_tail_r + 1'b1;
      end
      if (decided_pop) begin
        decided_head_r <= decided_head_r + 1'b1;
      end
      decided_count_r <= decided_count_r + (DECIDED_W + 1)'(i_hdr_valid)
          - (DECIDED_W + 1)'(decided_pop);
    end
  end

  // Addresses written since reset
  logic [DEPTH-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (c_write_r) begin
      written_r[c_addr_r] <= 1'b1;
    end
  end

  // Handshakes
  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !o_wr_ready |=> i_wr_valid);
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !o_wr_ready |=> $stable(
      {i_wr_slot, i_wr_word, i_wr_data, i_wr_last, i_wr_desc}
  ));
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid && !i_wr_ready |=> o_wr_valid);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid && !i_wr_ready |=> $stable(
      {o_wr_slot, o_wr_word, o_wr_data, o_wr_last, o_wr_desc}
  ));

  // Framing
  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr_word == in_word_r);
  a_last_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> i_wr_last == (i_wr_word == LAST_WORD));
  a_frame_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && (i_wr_word != '0) |-> i_wr_desc.harq == in_harq_r && i_wr_slot == in_slot_r);

  // Decisions
  a_combined_identity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr_valid && o_hdr_status.combined |-> i_hdr.retx && valid_r[i_hdr.process]
      && bank_r[i_hdr.process] == i_hdr.bank && code_r[i_hdr.process] == i_hdr.code
      && shorten_r[i_hdr.process] == i_hdr.shorten);
  a_decided_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr_valid |-> decided_count_r < (DECIDED_W + 1)'(DECIDED_DEPTH));
  a_frame_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decided_pop |-> decided_count_r != '0 && i_wr_desc.harq == decided_r[decided_head_r]);

  // Reads
  a_read_combined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en |-> a_valid_r && a_desc_r.harq.combined);
  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |-> written_r[a_addr_r]);
  a_read_after_write_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en |-> !(b_valid_r && b_addr_r == a_addr_r));
  a_read_after_write_c :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en |-> !(c_write_r && c_addr_r == a_addr_r));
  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_write_r |-> c_valid_r);
`endif

endmodule
