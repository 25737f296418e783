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
  logic              enter_en;
  logic [SLOT_W-1:0] enter_slot;
  logic [SLOT_W-1:0] move_slot;

  btn_core_decision #(
      .SLOTS(SLOTS)
  ) u_decision (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enter_en  (i_enter_en),
      .i_enter_slot(i_enter_slot),
      .i_move_slot (i_move_slot),
      .o_enter_en  (enter_en),
      .o_enter_slot(enter_slot),
      .o_move_slot (move_slot)
  );

  // STORAGE
  logic [SLOTS-1:0][Z-1:0] channel_r;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (enter_en && enter_slot == SLOT_W'(slot)) begin
        channel_r[slot] <= i_enter_hard;
      end
    end
  end

  assign o_move_channel = channel_r[move_slot];

endmodule
