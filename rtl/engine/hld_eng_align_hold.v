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

    reg     [NUM_PATHS*DELAY_W-1:0] delay_reg;
    reg     [        NUM_PATHS-1:0] held_reg;
    reg     [ NUM_PATHS*MODE_W-1:0] mode_seen_reg;

    wire                            acquire = update & ~use_held;

    integer                         p;

    // A clear in the clock of an acquisition wins, so the next capture of
    // the path acquires again.
    always @(posedge clk) begin
        if (!rst_n || clear) begin
            delay_reg     <= {(NUM_PATHS * DELAY_W) {1'b0}};
            held_reg      <= {NUM_PATHS{1'b0}};
            mode_seen_reg <= {(NUM_PATHS * MODE_W) {1'b0}};
        end else begin
            mode_seen_reg <= mode;
            for (p = 0; p < NUM_PATHS; p = p + 1) begin
                if (acquire && (path == p[`HLD_PATH_SEL_W-1:0])) begin
                    delay_reg[p*DELAY_W+:DELAY_W] <= estimate;
                    held_reg[p]                   <= 1'b1;
                end
                if (quarantine_clear[p] ||
                    (mode[p*MODE_W+:MODE_W] != mode_seen_reg[p*MODE_W+:MODE_W])) begin
                    held_reg[p] <= 1'b0;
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

    assign use_held   = held_reg[path] & window_reg;
    assign held_delay = path_delay;
    assign delays     = delay_reg;
    assign held       = held_reg;

endmodule
