// ============================================================================
// tnx_ctx_regs.vh
// Register identifiers of the context unit
// ============================================================================
// Included inside the bodies of tnx_ctx_regs and tnx_ctx_regmap, so it has no
// include guard.

localparam IRQ_N = `TNX_IRQ_LIM_ERROR + 1;

// Register identifiers
localparam [5:0] R_NONE = 6'd0;
localparam [5:0] R_ID = 6'd1;
localparam [5:0] R_CTRL = 6'd2;
localparam [5:0] R_STATUS = 6'd3;
localparam [5:0] R_RAMP = 6'd4;
localparam [5:0] R_LATENCY = 6'd5;
localparam [5:0] R_GUARD_MIN = 6'd6;
localparam [5:0] R_GUARD_BINS = 6'd7;
localparam [5:0] R_IRQ_STATUS = 6'd8;
localparam [5:0] R_IRQ_ENABLE = 6'd9;
localparam [5:0] R_CAL_ADDR_LO = 6'd10;
localparam [5:0] R_CAL_ADDR_HI = 6'd11;
localparam [5:0] R_CAL_F0_LO = 6'd12;
localparam [5:0] R_CAL_F0_HI = 6'd13;
localparam [5:0] R_CAL_STEP_LO = 6'd14;
localparam [5:0] R_CAL_STEP_HI = 6'd15;
localparam [5:0] R_CAL_POINTS = 6'd16;
localparam [5:0] R_CAL_CTRL = 6'd17;
localparam [5:0] R_CAL_STATUS = 6'd18;
localparam [5:0] R_LIM_ADDR_LO = 6'd19;
localparam [5:0] R_LIM_ADDR_HI = 6'd20;
localparam [5:0] R_LIM_CTRL = 6'd21;
localparam [5:0] R_LIM_STATUS = 6'd22;
localparam [5:0] R_LIM_INUSE = 6'd23;
localparam [5:0] C_DESC = 6'd24;
localparam [5:0] C_RING_BASE_LO = 6'd25;
localparam [5:0] C_RING_BASE_HI = 6'd26;
localparam [5:0] C_RING_SIZE = 6'd27;
localparam [5:0] C_RING_HEAD = 6'd28;
localparam [5:0] C_RING_TAIL = 6'd29;
localparam [5:0] C_CTRL = 6'd30;
localparam [5:0] C_STATUS = 6'd31;
localparam [5:0] C_POINTS_DONE = 6'd32;
localparam [5:0] C_DEFERRALS = 6'd33;
localparam [5:0] C_OVERFLOWS = 6'd34;
localparam [5:0] C_WORST_MARGIN = 6'd35;
