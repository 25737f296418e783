// Channel hard decisions of one information column for every slot.
module btn_core_channel #(
    parameter int Z = 64,
    parameter int SLOTS = 4,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // FRAME ENTRY FROM THE LOAD STAGE
    input logic              i_enter_en,
    input logic [SLOT_W-1:0] i_enter_slot,
    input logic [     Z-1:0] i_enter_hard,  // one cycle after i_enter_en

    // RESULT OF A STOPPED SLOT
    input  logic [SLOT_W-1:0] i_move_slot,
    output logic [     Z-1:0] o_move_channel  // one cycle after i_move_slot
);

  // DECISION COPIES
  // Registered here for the same reason as in btn_core_col.
  logic              enter_en_r;
  logic [SLOT_W-1:0] enter_slot_r;
  logic [SLOT_W-1:0] move_slot_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enter_en_r <= 1'b0;
    end else begin
      enter_en_r <= i_enter_en;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    enter_slot_r <= i_enter_slot;
    move_slot_r  <= i_move_slot;
  end

  // STORAGE
  logic [SLOTS-1:0][Z-1:0] channel_r;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (enter_en_r && enter_slot_r == SLOT_W'(slot)) begin
        channel_r[slot] <= i_enter_hard;
      end
    end
  end

  assign o_move_channel = channel_r[move_slot_r];

endmodule
