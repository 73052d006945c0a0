// ============================================================================
// hld_eng_align_hold.v : held loop delay of each path
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align_hold (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // flag clears
    input wire [`HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode,
    input wire [            `HLD_NUM_PATHS-1:0] quarantine_clear,

    // capture of the job
    input  wire [`HLD_PATH_SEL_W-1:0] path,
    input  wire [     `HLD_LAG_W-1:0] peak_lag,
    input  wire                       update,
    input  wire [   `HLD_DELAY_W-1:0] estimate,
    output wire                       use_held,
    output wire [   `HLD_DELAY_W-1:0] held_delay,

    // status
    output wire [`HLD_NUM_PATHS*`HLD_DELAY_W-1:0] delays,
    output wire [             `HLD_NUM_PATHS-1:0] held
);

    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam MODE_W = `HLD_MODE_W;
    localparam LAG_W = `HLD_LAG_W;
    localparam DELAY_W = `HLD_DELAY_W;
    localparam FRAC_W = `HLD_FRAC_W;
    localparam CENTER_W = DELAY_W + 1 - FRAC_W;
    localparam DIFF_W = ((CENTER_W > LAG_W) ? CENTER_W : LAG_W) + 1;
    localparam signed [DIFF_W-1:0] WINDOW = 1;

    // ------------------------------------------------------------------------
    // Held delays and flags
    // ------------------------------------------------------------------------

    reg  [NUM_PATHS*DELAY_W-1:0] delay_reg;
    reg  [        NUM_PATHS-1:0] held_reg;
    reg  [ NUM_PATHS*MODE_W-1:0] mode_seen_reg;
    wire [        NUM_PATHS-1:0] flag_clear;
    wire [        NUM_PATHS-1:0] held_now;

    wire                         acquire = update & ~use_held;

    genvar path_index;
    integer p;

    // A clear shows in the clock of its pulse or mode change, and a capture
    // deciding in that clock already sees the flag cleared.
    generate
        for (path_index = 0; path_index < NUM_PATHS; path_index = path_index + 1) begin : g_clear
            assign flag_clear[path_index] = quarantine_clear[path_index] |
                (mode[path_index*MODE_W+:MODE_W] != mode_seen_reg[path_index*MODE_W+:MODE_W]);
        end
    endgenerate

    assign held_now = held_reg & ~flag_clear;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            delay_reg     <= {(NUM_PATHS * DELAY_W) {1'b0}};
            held_reg      <= {NUM_PATHS{1'b0}};
            mode_seen_reg <= {(NUM_PATHS * MODE_W) {1'b0}};
        end else begin
            mode_seen_reg <= mode;
            held_reg      <= held_now;
            for (p = 0; p < NUM_PATHS; p = p + 1) begin
                if (acquire && (path == p[`HLD_PATH_SEL_W-1:0])) begin
                    delay_reg[p*DELAY_W+:DELAY_W] <= estimate;
                    held_reg[p]                   <= 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Window around the held lag
    // ------------------------------------------------------------------------

    // The held delay of the job path only changes at the job's own update,
    // so both stages are settled long before the next decision.
    wire [DELAY_W-1:0] path_delay = delay_reg[path*DELAY_W+:DELAY_W];
    // nearest whole sample, half up
    wire [CENTER_W-1:0] rounded = {1'b0, path_delay[DELAY_W-1:FRAC_W]} +
        {{(CENTER_W - 1) {1'b0}}, path_delay[FRAC_W-1]};

    reg [CENTER_W-1:0] center_reg;
    reg window_reg;

    wire signed [DIFF_W-1:0] peak_whole = {{(DIFF_W - LAG_W) {1'b0}}, peak_lag};
    wire signed [DIFF_W-1:0] held_whole = {{(DIFF_W - CENTER_W) {1'b0}}, center_reg};
    wire signed [DIFF_W-1:0] lag_offset = peak_whole - held_whole;

    always @(posedge clk) begin
        center_reg <= rounded;
        window_reg <= (lag_offset >= -WINDOW) && (lag_offset <= WINDOW);
    end

    // The engine reset shows as the reset values from its first clock
    assign use_held   = held_now[path] & window_reg;
    assign held_delay = path_delay;
    assign delays     = clear ? {(NUM_PATHS * DELAY_W) {1'b0}} : delay_reg;
    assign held       = clear ? {NUM_PATHS{1'b0}} : held_now;

endmodule
