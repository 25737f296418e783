// Code table: two banks of codes, write checks, bank references and commit sequencing.
module btn_ctab
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int NUM_CODES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER ACCESS FROM THE CSR BLOCK
    input  logic                  i_reg_req,
    input  logic                  i_reg_write,
    input  logic [APB_ADDR_W-1:0] i_reg_addr,
    input  logic [          31:0] i_reg_wdata,
    output logic                  o_reg_ack,
    output logic [          31:0] o_reg_rdata,
    output logic                  o_reg_err,

    // MCS MAPS AND COMMITS
    input  mcs_map_t [NUM_STREAMS-1:0] i_map_shadow,
    output mcs_map_t [NUM_STREAMS-1:0] o_map_active,
    output logic     [NUM_STREAMS-1:0] o_commit_pending,
    output logic     [NUM_STREAMS-1:0] o_commit_landed,
    input  logic     [NUM_STREAMS-1:0] i_in_frame,
    input  logic     [NUM_STREAMS-1:0] i_frame_end,

    // BANK OPENED BY CT_WSEL, completion cycle
    output logic o_bank_open,
    output logic o_bank_open_bank,

    // BANK REFERENCES
    input logic [NUM_STREAMS-1:0] i_ref_inc,
    input logic [NUM_STREAMS-1:0] i_ref_inc_bank,
    input logic                   i_ref_dec,
    input logic                   i_ref_dec_bank,
    input logic                   i_enc_ref_dec,
    input logic                   i_enc_ref_dec_bank,

    // CODE SETTINGS AND DECODER ROWS
    output code_cfg_t [    NUM_BANKS-1:0][MAX_CODES-1:0] o_code_cfg,
    input  logic                                         i_row_rd_en,
    input  logic                                         i_row_rd_bank,
    input  logic      [       CODE_W-1:0]                i_row_rd_code,
    input  logic      [              1:0]                i_row_rd_group,
    output row_t      [ROWS_PER_BEAT-1:0]                o_row_rd_rows,

    // ENCODER COPY: rows of eight columns and the staircase, one cycle after the read
    input  logic                                                i_enc_rd_en,
    input  logic                                                i_enc_rd_bank,
    input  logic [  CODE_W-1:0]                                 i_enc_rd_code,
    input  logic [         2:0]                                 i_enc_rd_group,
    output logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0]              o_enc_rd_mask,
    output logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] o_enc_rd_shift,
    output logic [MAX_ROWS-1:0][      SHIFT_W-1:0]              o_enc_rd_diag,
    output logic [MAX_ROWS-1:0][      SHIFT_W-1:0]              o_enc_rd_sub
);

  localparam int ROW_W = $clog2(MAX_ROWS);
  localparam int COL_W = $clog2(NUM_COLS);
  localparam int CODE_IDX_W = (NUM_CODES > 1) ? $clog2(NUM_CODES) : 1;
  localparam int ORDER_LO_LAYERS = 8;
  localparam int MASK_COUNT_W = $clog2(NUM_COLS + 1);

  // Register fields
  localparam int CODE_ROWS_LSB = 0;
  localparam int CODE_OFFSET_LSB = 4;
  localparam int CODE_VALID_BIT = 31;
  localparam int STS_PENDING_LSB = 0;
  localparam int STS_OPEN_LSB = 4;
  localparam int STS_ACTIVE_LSB = 8;
  localparam int STS_REFERENCED_LSB = 12;
  localparam logic [31:0] CODE_CFG_WRITABLE = 32'h8000_003F;  // VALID is read only
  localparam logic [31:0] ORDER_HI_WRITABLE = 32'h0000_00FF;
  localparam logic [31:0] WSEL_WRITABLE = 32'h0000_0003;
  localparam logic [31:0] COMMIT_WRITABLE = (32'd1 << NUM_STREAMS) - 32'd1;
  localparam logic [31:0] CT_DATA_WRITABLE = 32'h0000_007F;

  // Address windows
  localparam logic [15:0] CODE_WINDOW_MASK = 16'hFE00;
  localparam logic [15:0] MCS_ACTIVE_WINDOW_MASK = 16'hFF80;
  localparam logic [15:0] CT_DATA_WINDOW_MASK = 16'h8000;
  localparam int CODE_STRIDE_LSB = 4;
  localparam int CODE_FIELD_W = 5;  // the CODE window has room for 32 codes
  localparam int CT_DATA_W = $bits(SHIFT_NONE);
  localparam int CT_DATA_CODE_LSB = 12;
  localparam int CT_DATA_ROW_LSB = 8;
  localparam int CT_DATA_COL_LSB = 2;
  localparam int MCS_STREAM_BIT = 6;
  localparam int MCS_ENTRY_LSB = 2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CHECK,
    ST_DONE
  } state_e;

  typedef enum logic [3:0] {
    REQ_NONE,
    REQ_WSEL,
    REQ_COMMIT,
    REQ_COMMIT_STS,
    REQ_CODE_CFG,
    REQ_ORDER_LO,
    REQ_ORDER_HI,
    REQ_MCS_ACTIVE,
    REQ_CT_DATA
  } req_e;

  // STATE
  logic      [NUM_BANKS-1:0]                open_r;
  logic      [NUM_BANKS-1:0]                open_nxt;
  logic                                     open_bank;
  logic                                     any_open;
  code_cfg_t [NUM_BANKS-1:0][NUM_CODES-1:0] cfg_r;
  code_cfg_t [NUM_BANKS-1:0][NUM_CODES-1:0] cfg_nxt;

  assign any_open  = |open_r;
  assign open_bank = open_r[1];

  // COMMITS AND REFERENCES
  logic [NUM_STREAMS-1:0]                commit_req;
  logic [NUM_STREAMS-1:0][NUM_BANKS-1:0] shadow_names;
  logic [  NUM_BANKS-1:0]                bank_active;
  logic [  NUM_BANKS-1:0]                bank_referenced;
  logic [  NUM_BANKS-1:0]                bank_busy_nxt;
  logic [  NUM_BANKS-1:0]                bank_busy_r;

  btn_ctab_commit u_commit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_commit_req      (commit_req),
      .i_map_shadow      (i_map_shadow),
      .o_map_active      (o_map_active),
      .o_commit_pending  (o_commit_pending),
      .o_commit_landed   (o_commit_landed),
      .i_in_frame        (i_in_frame),
      .i_frame_end       (i_frame_end),
      .i_ref_inc         (i_ref_inc),
      .i_ref_inc_bank    (i_ref_inc_bank),
      .i_ref_dec         (i_ref_dec),
      .i_ref_dec_bank    (i_ref_dec_bank),
      .i_enc_ref_dec     (i_enc_ref_dec),
      .i_enc_ref_dec_bank(i_enc_ref_dec_bank),
      .o_shadow_names    (shadow_names),
      .o_bank_active     (bank_active),
      .o_bank_referenced (bank_referenced),
      .o_bank_busy_nxt   (bank_busy_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r <= '0;
    end else begin
      bank_busy_r <= bank_busy_nxt;
    end
  end

  // ADDRESS DECODE
  req_e                    req_kind;
  logic [CODE_FIELD_W-1:0] addr_code;
  logic [       ROW_W-1:0] addr_row;
  logic [       COL_W-1:0] addr_col;
  logic                    addr_range_err;

  always_comb begin
    req_kind       = REQ_NONE;
    addr_code      = '0;
    addr_row       = '0;
    addr_col       = '0;
    addr_range_err = 1'b0;

    if (i_reg_addr == REG_CT_WSEL) begin
      req_kind = REQ_WSEL;
    end else if (i_reg_addr == REG_COMMIT) begin
      req_kind = REQ_COMMIT;
    end else if (i_reg_addr == REG_COMMIT_STS) begin
      req_kind = REQ_COMMIT_STS;
    end else if ((i_reg_addr & CODE_WINDOW_MASK) == REG_CODE_BASE) begin
      addr_code = i_reg_addr[CODE_STRIDE_LSB+:CODE_FIELD_W];
      addr_range_err = (32'(addr_code) >= NUM_CODES);
      case (i_reg_addr[CODE_STRIDE_LSB-1:0])
        REG_CODE_CFG[CODE_STRIDE_LSB-1:0]:      req_kind = REQ_CODE_CFG;
        REG_CODE_ORDER_LO[CODE_STRIDE_LSB-1:0]: req_kind = REQ_ORDER_LO;
        REG_CODE_ORDER_HI[CODE_STRIDE_LSB-1:0]: req_kind = REQ_ORDER_HI;
        default:                                req_kind = REQ_NONE;
      endcase
    end else if ((i_reg_addr & MCS_ACTIVE_WINDOW_MASK) == REG_MCS_ACTIVE_BASE) begin
      req_kind = REQ_MCS_ACTIVE;
    end else if ((i_reg_addr & CT_DATA_WINDOW_MASK) == REG_CT_DATA_BASE) begin
      req_kind = REQ_CT_DATA;
      addr_code = CODE_FIELD_W'(i_reg_addr[CT_DATA_CODE_LSB+:CODE_W]);
      addr_row = i_reg_addr[CT_DATA_ROW_LSB+:ROW_W];
      addr_col = i_reg_addr[CT_DATA_COL_LSB+:COL_W];
      addr_range_err = (32'(addr_code) >= NUM_CODES) || (32'(addr_row) >= MAX_ROWS)
                     || (32'(addr_col) >= NUM_COLS);
    end

    if (i_reg_addr[1:0] != 2'b00) begin
      req_kind = REQ_NONE;
    end
  end

  // REQUEST SEQUENCE
  state_e                     state_r;
  state_e                     state_nxt;
  req_e                       kind_r;
  logic                       write_r;
  logic      [CODE_IDX_W-1:0] code_r;
  logic      [     ROW_W-1:0] row_r;
  logic      [     COL_W-1:0] col_r;
  logic                       range_err_r;
  logic                       stream_r;
  logic      [   ENTRY_W-1:0] entry_r;
  col_mask_t                  row_mask;
  logic                       err_r;
  logic      [          31:0] rdata_r;
  logic                       start;

  assign start = (state_r == ST_IDLE) && i_reg_req;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:  if (i_reg_req) state_nxt = ST_CHECK;
      ST_CHECK: state_nxt = ST_DONE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Request capture
  always_ff @(posedge i_clk) begin
    if (start) begin
      kind_r      <= req_kind;
      write_r     <= i_reg_write;
      code_r      <= CODE_IDX_W'(addr_code);
      row_r       <= addr_row;
      col_r       <= addr_col;
      range_err_r <= addr_range_err;
      stream_r    <= i_reg_addr[MCS_STREAM_BIT];
      entry_r     <= i_reg_addr[MCS_ENTRY_LSB+:ENTRY_W];
    end
  end

  // Mask row of the open bank
  logic                      mask_rd;
  col_mask_t [NUM_BANKS-1:0] bank_reg_mask;

  assign mask_rd  = start && !addr_range_err;
  assign row_mask = range_err_r ? '0 : bank_reg_mask[open_bank];

  // SHIFT ACCESS TO THE OPEN BANK
  logic                              shift_rd;
  logic                              shift_block;
  logic [  SHIFT_W-1:0]              shift_wdata;
  logic [NUM_BANKS-1:0][SHIFT_W-1:0] bank_reg_shift;
  logic [  SHIFT_W-1:0]              open_shift;

  assign shift_rd = start && (req_kind == REQ_CT_DATA) && !addr_range_err && any_open;
  assign shift_block = (i_reg_wdata[CT_DATA_W-1:0] != SHIFT_NONE);
  assign shift_wdata = shift_block ? i_reg_wdata[SHIFT_W-1:0] : '0;
  assign open_shift = bank_reg_shift[open_bank];

  // CHECKS
  code_cfg_t                    code_sel;
  logic      [      ROWS_W-1:0] rows;
  logic      [MASK_COUNT_W-1:0] row_blocks;
  logic                         parity_col;
  logic      [         COL_W:0] col_plus_rows;
  logic                         staircase_err;
  logic                         order_err;
  logic                         reserved_err;
  logic                         check_err;
  logic      [            31:0] check_rdata;
  logic      [            31:0] wdata;

  assign wdata = i_reg_wdata;
  assign code_sel = cfg_r[open_bank][code_r];
  assign rows = code_sel.rows;
  assign col_plus_rows = (COL_W + 1)'(col_r) + (COL_W + 1)'(rows);

  // Parity column j = c + M - 40 may hold blocks in rows j and j + 1 only.
  assign parity_col = (col_plus_rows >= (COL_W + 1)'(NUM_COLS));
  assign staircase_err = parity_col
      && ((COL_W + 1)'(row_r) + (COL_W + 1)'(NUM_COLS) != col_plus_rows)
      && ((COL_W + 1)'(row_r) + (COL_W + 1)'(NUM_COLS - 1) != col_plus_rows);

  always_comb begin
    row_blocks = '0;
    for (int c = 0; c < NUM_COLS; c++) begin
      row_blocks = row_blocks + MASK_COUNT_W'(row_mask[c]);
    end
  end

  always_comb begin
    order_err = 1'b0;
    for (int layer = 0; layer < ORDER_LO_LAYERS; layer++) begin
      if ((kind_r == REQ_ORDER_LO) && (32'(layer) < 32'(rows))
          && (wdata[LAYER_W*layer+:LAYER_W] >= rows)) begin
        order_err = 1'b1;
      end
    end
    for (int layer = ORDER_LO_LAYERS; layer < MAX_ROWS; layer++) begin
      if ((kind_r == REQ_ORDER_HI) && (32'(layer) < 32'(rows))
          && (wdata[LAYER_W*(layer-ORDER_LO_LAYERS)+:LAYER_W] >= rows)) begin
        order_err = 1'b1;
      end
    end
  end

  always_comb begin
    reserved_err = 1'b0;
    case (kind_r)
      REQ_WSEL:     reserved_err = |(wdata & ~WSEL_WRITABLE);
      REQ_COMMIT:   reserved_err = |(wdata & ~COMMIT_WRITABLE);
      REQ_CODE_CFG: reserved_err = |(wdata & ~CODE_CFG_WRITABLE);
      REQ_ORDER_HI: reserved_err = |(wdata & ~ORDER_HI_WRITABLE);
      REQ_CT_DATA:  reserved_err = |(wdata & ~CT_DATA_WRITABLE);
      default:      reserved_err = 1'b0;
    endcase
  end

  always_comb begin
    check_err   = 1'b0;
    check_rdata = '0;
    case (kind_r)
      REQ_WSEL: begin
        check_rdata = any_open ? 32'(open_bank) : 32'(WSEL_NONE);
        if (write_r) begin
          check_err = reserved_err || (wdata[1:0] == 2'd3);
        end
      end

      REQ_COMMIT: begin
        check_rdata = 32'(o_commit_pending);
        check_err   = write_r && reserved_err;
      end

      REQ_COMMIT_STS: begin
        check_rdata[STS_PENDING_LSB+:NUM_STREAMS] = o_commit_pending;
        check_rdata[STS_OPEN_LSB+:NUM_BANKS] = open_r;
        check_rdata[STS_ACTIVE_LSB+:NUM_BANKS] = bank_active;
        check_rdata[STS_REFERENCED_LSB+:NUM_BANKS] = bank_referenced;
        check_err = write_r;
      end

      REQ_CODE_CFG: begin
        check_rdata[CODE_ROWS_LSB+:ROWS_W] = code_sel.rows;
        check_rdata[CODE_OFFSET_LSB+:OFFSET_W] = code_sel.offset;
        check_rdata[CODE_VALID_BIT] = code_sel.valid;
        check_err = range_err_r || !any_open;
        if (write_r) begin
          check_err = check_err || reserved_err
                    || (wdata[CODE_ROWS_LSB+:ROWS_W] < ROWS_W'(MIN_ROWS))
                    || (wdata[CODE_ROWS_LSB+:ROWS_W] > ROWS_W'(MAX_ROWS));
        end
      end

      REQ_ORDER_LO: begin
        check_rdata = 32'(code_sel.order[ORDER_LO_LAYERS-1:0]);
        check_err   = range_err_r || !any_open;
        if (write_r) begin
          check_err = check_err || !code_sel.valid || order_err;
        end
      end

      REQ_ORDER_HI: begin
        check_rdata = 32'(code_sel.order[MAX_ROWS-1:ORDER_LO_LAYERS]);
        check_err   = range_err_r || !any_open;
        if (write_r) begin
          check_err = check_err || reserved_err || !code_sel.valid || order_err;
        end
      end

      REQ_MCS_ACTIVE: begin
        check_rdata = 32'(o_map_active[stream_r][entry_r]);
        check_err   = write_r;
      end

      REQ_CT_DATA: begin
        check_rdata = row_mask[col_r] ? 32'(open_shift) : 32'(SHIFT_NONE);
        check_err   = range_err_r || !any_open || !code_sel.valid || (32'(row_r) >= 32'(rows));
        if (write_r) begin
          check_err = check_err || reserved_err;
          if (shift_block) begin
            check_err = check_err
                      || (32'(wdata[CT_DATA_W-1:0]) >= Z)
                      || (!row_mask[col_r] && (32'(row_blocks) >= MAX_ROW_BLOCKS))
                      || staircase_err;
          end
        end
      end

      default: check_err = 1'b1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_CHECK) begin
      err_r   <= check_err;
      rdata_r <= check_rdata;
    end
  end

  // COMPLETION
  // The acknowledge cycle is the APB completion cycle, and every write takes
  // effect at its end. The bank busy check of CT_WSEL uses the state of this
  // cycle from bank_busy_r, so a reference released in this cycle still counts.
  logic done;
  logic wsel_open;
  logic wsel_busy_err;
  logic apply;

  assign done = (state_r == ST_DONE);
  assign wsel_open = (kind_r == REQ_WSEL) && write_r && !wdata[1];
  assign wsel_busy_err = wsel_open && bank_busy_r[wdata[0]];
  assign apply = done && write_r && !err_r && !wsel_busy_err;

  assign o_reg_ack = done;
  assign o_reg_err = err_r || wsel_busy_err;
  assign o_reg_rdata = rdata_r;

  assign o_bank_open = apply && wsel_open;
  assign o_bank_open_bank = wdata[0];

  // OPEN BANK AND COMMIT REQUESTS
  always_comb begin
    open_nxt   = open_r;
    commit_req = '0;
    if (apply && (kind_r == REQ_WSEL)) begin
      open_nxt = '0;
      if (wsel_open) begin
        open_nxt[wdata[0]] = 1'b1;
      end
    end
    if (apply && (kind_r == REQ_COMMIT)) begin
      commit_req = wdata[NUM_STREAMS-1:0];
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (commit_req[s] && |(shadow_names[s] & open_r)) begin
          open_nxt = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_nxt;
    end
  end

  // CODE SETTINGS
  logic [ROWS_W-1:0] new_rows;

  assign new_rows = wdata[CODE_ROWS_LSB+:ROWS_W];

  always_comb begin
    cfg_nxt = cfg_r;
    if (apply) begin
      case (kind_r)
        REQ_CODE_CFG: begin
          cfg_nxt[open_bank][code_r].valid  = 1'b1;
          cfg_nxt[open_bank][code_r].rows   = new_rows;
          cfg_nxt[open_bank][code_r].offset = wdata[CODE_OFFSET_LSB+:OFFSET_W];
          for (int layer = 0; layer < MAX_ROWS; layer++) begin
            cfg_nxt[open_bank][code_r].order[layer] =
                (32'(layer) < 32'(new_rows)) ? LAYER_W'(layer) : '0;
          end
        end

        REQ_ORDER_LO: begin
          for (int layer = 0; layer < ORDER_LO_LAYERS; layer++) begin
            if (32'(layer) < 32'(rows)) begin
              cfg_nxt[open_bank][code_r].order[layer] = wdata[LAYER_W*layer+:LAYER_W];
            end
          end
        end

        REQ_ORDER_HI: begin
          for (int layer = ORDER_LO_LAYERS; layer < MAX_ROWS; layer++) begin
            if (32'(layer) < 32'(rows)) begin
              cfg_nxt[open_bank][code_r].order[layer] =
                  wdata[LAYER_W*(layer-ORDER_LO_LAYERS)+:LAYER_W];
            end
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  always_comb begin
    o_code_cfg = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 0; n < NUM_CODES; n++) begin
        o_code_cfg[b][n] = cfg_r[b][n];
      end
    end
  end

  // BANK RAMS AND BLOCK MASKS
  // The masks are flops beside each bank's RAMs, and their reads are
  // registered so that they line up with the RAM word.
  logic                                                                          shift_write;
  logic                                                                          mask_clear;
  row_shift_t [NUM_BANKS-1:0][ROWS_PER_BEAT-1:0]                                 bank_row_shift;
  logic       [NUM_BANKS-1:0][     MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] bank_enc_shift;
  logic       [NUM_BANKS-1:0][     MAX_ROWS-1:0][      SHIFT_W-1:0]              bank_enc_diag;
  logic       [NUM_BANKS-1:0][     MAX_ROWS-1:0][      SHIFT_W-1:0]              bank_enc_sub;
  col_mask_t  [NUM_BANKS-1:0][ROWS_PER_BEAT-1:0]                                 bank_row_mask;
  logic       [NUM_BANKS-1:0][     MAX_ROWS-1:0][COLS_PER_WORD-1:0]              bank_enc_mask;

  assign shift_write = apply && (kind_r == REQ_CT_DATA);
  assign mask_clear  = apply && (kind_r == REQ_CODE_CFG);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    btn_ctab_bank #(
        .NUM_CODES(NUM_CODES)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_row_rd_en   (i_row_rd_en && (32'(i_row_rd_bank) == b)),
        .i_row_rd_code (i_row_rd_code),
        .i_row_rd_group(i_row_rd_group),
        .o_row_rd_shift(bank_row_shift[b]),
        .i_enc_rd_en   (i_enc_rd_en && (32'(i_enc_rd_bank) == b)),
        .i_enc_rd_code (i_enc_rd_code),
        .i_enc_rd_group(i_enc_rd_group),
        .o_enc_rd_shift(bank_enc_shift[b]),
        .o_enc_rd_diag (bank_enc_diag[b]),
        .o_enc_rd_sub  (bank_enc_sub[b]),
        .i_reg_rd_en   (shift_rd && open_r[b]),
        .i_reg_wr_en   (shift_write && open_r[b]),
        .i_reg_code    (shift_rd ? CODE_W'(addr_code) : CODE_W'(code_r)),
        .i_reg_row     (shift_rd ? addr_row : row_r),
        .i_reg_col     (shift_rd ? addr_col : col_r),
        .i_reg_rows    (rows),
        .i_reg_shift   (shift_wdata),
        .o_reg_shift   (bank_reg_shift[b])
    );

    btn_ctab_mask #(
        .NUM_CODES(NUM_CODES)
    ) u_mask (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_clear       (mask_clear && open_r[b]),
        .i_write       (shift_write && open_r[b]),
        .i_wr_code     (CODE_W'(code_r)),
        .i_wr_row      (row_r),
        .i_wr_col      (col_r),
        .i_wr_block    (shift_block),
        .i_reg_rd_en   (mask_rd),
        .i_reg_code    (CODE_W'(addr_code)),
        .i_reg_row     (addr_row),
        .o_reg_mask    (bank_reg_mask[b]),
        .i_row_rd_en   (i_row_rd_en && (32'(i_row_rd_bank) == b)),
        .i_row_rd_code (i_row_rd_code),
        .i_row_rd_group(i_row_rd_group),
        .o_row_rd_mask (bank_row_mask[b]),
        .i_enc_rd_en   (i_enc_rd_en && (32'(i_enc_rd_bank) == b)),
        .i_enc_rd_code (i_enc_rd_code),
        .i_enc_rd_group(i_enc_rd_group),
        .o_enc_rd_mask (bank_enc_mask[b])
    );
  end

  // DATA PATH READS
  logic row_bank_r;
  logic enc_bank_r;

  always_ff @(posedge i_clk) begin
    if (i_row_rd_en) begin
      row_bank_r <= i_row_rd_bank;
    end
    if (i_enc_rd_en) begin
      enc_bank_r <= i_enc_rd_bank;
    end
  end

  always_comb begin
    for (int k = 0; k < ROWS_PER_BEAT; k++) begin
      o_row_rd_rows[k].mask  = bank_row_mask[row_bank_r][k];
      o_row_rd_rows[k].shift = bank_row_shift[row_bank_r][k];
    end
  end

  assign o_enc_rd_mask  = bank_enc_mask[enc_bank_r];
  assign o_enc_rd_shift = bank_enc_shift[enc_bank_r];
  assign o_enc_rd_diag  = bank_enc_diag[enc_bank_r];
  assign o_enc_rd_sub   = bank_enc_sub[enc_bank_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_busy_prediction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_IDLE) |-> (bank_busy_r == (bank_active | bank_referenced)));
  a_one_open_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(open_r));
  a_open_not_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_open |-> !bank_active[open_bank] && !bank_referenced[open_bank]);
  a_row_read_closed_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_rd_en |-> !open_r[i_row_rd_bank]);
  a_enc_read_closed_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enc_rd_en |-> !open_r[i_enc_rd_bank]);
  a_write_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apply && (kind_r inside {REQ_CODE_CFG, REQ_ORDER_LO, REQ_ORDER_HI, REQ_CT_DATA})
      |-> any_open && !bank_active[open_bank] && !bank_referenced[open_bank]);
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_refs
    a_ref_inc_closed_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ref_inc[s] |-> !open_r[i_ref_inc_bank[s]]);
  end
  a_bank_open_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_open |-> o_reg_ack && !o_reg_err && (kind_r == REQ_WSEL) && (wdata[31:1] == '0));
  a_bank_open_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_open |-> (open_nxt == (NUM_BANKS'(1) << o_bank_open_bank)));
  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_ack |=> !o_reg_ack);
  a_ack_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_ack |-> i_reg_req);
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg_req && !o_reg_ack |=> i_reg_req && $stable(
      i_reg_write
  ) && $stable(
      i_reg_addr
  ) && $stable(
      i_reg_wdata
  ));
  a_row_blocks_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_CHECK) |-> (32'(row_blocks) <= MAX_ROW_BLOCKS));
  a_new_block_on_staircase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shift_write && shift_block |-> !staircase_err && (32'(row_r) < 32'(rows)));
`endif

endmodule
