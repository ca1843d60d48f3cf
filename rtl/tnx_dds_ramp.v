// ============================================================================
// tnx_dds_ramp.v
// Ramp gain of one lane
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds_ramp #(
    parameter LANE = 0
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire        [`TNX_RAMP_W-1:0] i_ramp_log2,
    input  wire                          i_gen_valid,
    input  wire                          i_gen_tail,
    input  wire                          i_gen_up,
    input  wire        [            7:0] i_gen_up_cycle,
    input  wire signed [           11:0] i_gen_k0,
    input  wire        [            9:0] i_gen_hold,
    output wire        [           17:0] o_gain,
    output wire                          o_on
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam POS_W  = 10;
    localparam K_W    = 12;
    localparam GAIN_W = 18;
    localparam [1:0] LANE_ID = LANE;

    // Gain of the steady tone, A = (2^17 - 1) * GAIN_FULL / 2^22 = 8190.00001.
    // The ramp table is generated with the same value.
    localparam [GAIN_W-1:0] GAIN_FULL = 18'd262082;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Stage 1: lane offsets
    // ------------------------------------------------------------------------
    // The ramp length comes with the generation cycle and is the point's own.
    // lane_last_reg follows it one cycle late. It is read only in a ramp
    // down, which never falls in the first generation cycle of a point.
    wire       [POS_W:0] ramp_len = {{POS_W{1'b0}}, 1'b1} << i_ramp_log2;

    reg signed [K_W-1:0] lane_last_reg;

    always @(posedge clk) begin
        lane_last_reg <= $signed({1'b0, ramp_len}) - 12'sd1 - $signed({10'd0, LANE_ID});
    end

    wire signed [  K_W-1:0] lane_k = i_gen_k0 + $signed({10'd0, LANE_ID});

    reg                     valid1_reg;
    reg                     tail1_reg;
    reg                     up1_reg;
    reg                     before1_reg;
    reg signed  [  K_W-1:0] down1_reg;
    reg         [POS_W-1:0] limit1_reg;
    reg         [      3:0] ramp1_reg;

    always @(posedge clk) begin
        ramp1_reg   <= i_ramp_log2;
        tail1_reg   <= i_gen_tail;
        up1_reg     <= i_gen_up;
        before1_reg <= lane_k[K_W-1];
        down1_reg   <= lane_last_reg - i_gen_k0;
        limit1_reg  <= i_gen_up ? {i_gen_up_cycle, LANE_ID} : i_gen_hold;
    end

    // ------------------------------------------------------------------------
    // Stage 2: position and mode
    // ------------------------------------------------------------------------
    // A ramp down that meets an unfinished ramp up (settle shorter than the
    // ramp) follows the lower of the two positions, so the level never jumps.
    wire             past_end = tail1_reg && down1_reg[K_W-1];
    wire             in_down = tail1_reg && !before1_reg;
    wire [POS_W-1:0] down_pos = down1_reg[POS_W-1:0];
    wire [POS_W-1:0] tail_pos = (down_pos < limit1_reg) ? down_pos : limit1_reg;

    // Only the upper bits give the half-ramp mask
    /* verilator lint_off UNUSEDSIGNAL */
    wire [  POS_W:0] ramp1_len = {{POS_W{1'b0}}, 1'b1} << ramp1_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    reg              on2_reg;
    reg              ramp2_reg;
    reg  [POS_W-1:0] pos2_reg;
    reg  [POS_W-1:0] half_mask_reg;
    reg  [      3:0] shift_reg;

    always @(posedge clk) begin
        ramp2_reg     <= in_down || up1_reg;
        pos2_reg      <= in_down ? tail_pos : limit1_reg;
        half_mask_reg <= ramp1_len[POS_W:1] - 1'b1;
        shift_reg     <= 4'd10 - ramp1_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: table address
    // ------------------------------------------------------------------------
    // The second half of a ramp reads the mirrored entry
    wire mirror = |(pos2_reg & ~half_mask_reg);
    wire [POS_W-2:0] half_pos = (mirror ? ~pos2_reg[POS_W-2:0] : pos2_reg[POS_W-2:0]) &
        half_mask_reg[POS_W-2:0];
    wire [POS_W-1:0] odd_pos = {half_pos, 1'b1};
    wire [POS_W-1:0] address = odd_pos << shift_reg;

    reg on3_reg;
    reg ramp3_reg;
    reg mirror3_reg;
    reg [POS_W-1:0] address3_reg;

    always @(posedge clk) begin
        ramp3_reg    <= ramp2_reg;
        mirror3_reg  <= mirror;
        address3_reg <= address;
    end

    // ------------------------------------------------------------------------
    // Stage 4: table read
    // ------------------------------------------------------------------------
    wire [GAIN_W-1:0] entry;

    tnx_ramp_rom u_rom (
        .i_addr(address3_reg),
        .o_data(entry)
    );

    reg              on4_reg;
    reg              ramp4_reg;
    reg              mirror4_reg;
    reg [GAIN_W-1:0] entry4_reg;

    always @(posedge clk) begin
        ramp4_reg   <= ramp3_reg;
        mirror4_reg <= mirror3_reg;
        entry4_reg  <= entry;
    end

    // ------------------------------------------------------------------------
    // Stages 5 and 6: gain
    // ------------------------------------------------------------------------
    reg              on5_reg;
    reg [GAIN_W-1:0] gain5_reg;
    reg              on6_reg;
    reg [GAIN_W-1:0] gain6_reg;

    always @(posedge clk) begin
        if (!on4_reg) gain5_reg <= {GAIN_W{1'b0}};
        else if (!ramp4_reg) gain5_reg <= GAIN_FULL;
        else if (mirror4_reg) gain5_reg <= GAIN_FULL - entry4_reg;
        else gain5_reg <= entry4_reg;

        gain6_reg <= gain5_reg;
    end

    // ------------------------------------------------------------------------
    // Sample flags
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            valid1_reg <= 1'b0;
            on2_reg    <= 1'b0;
            on3_reg    <= 1'b0;
            on4_reg    <= 1'b0;
            on5_reg    <= 1'b0;
            on6_reg    <= 1'b0;
        end else begin
            valid1_reg <= i_gen_valid;
            on2_reg    <= valid1_reg && !past_end;
            on3_reg    <= on2_reg;
            on4_reg    <= on3_reg;
            on5_reg    <= on4_reg;
            on6_reg    <= on5_reg;
        end
    end

    assign o_gain = gain6_reg;
    assign o_on   = on6_reg;

endmodule
