// ============================================================================
// hld_eng_align_peak.v : correlation magnitude and peak tracking
// ============================================================================

module hld_eng_align_peak #(
    parameter ACC_W = 43,
    parameter LAG_W = 7,
    parameter CM_W  = 52
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // one lag per clock in rising order, lag 0 first
    input wire                    lag_valid,
    input wire        [LAG_W-1:0] lag,
    // verilator lint_off UNUSEDSIGNAL
    input wire signed [ACC_W-1:0] lag_re,
    input wire signed [ACC_W-1:0] lag_im,
    // verilator lint_on UNUSEDSIGNAL

    // peak and its neighbours
    output wire [LAG_W-1:0] peak_lag,
    output wire [ CM_W-1:0] peak_cm,
    output wire [ CM_W-1:0] below_cm,
    output wire [ CM_W-1:0] above_cm
);

    localparam DROP = 16;
    localparam MAG_W = ACC_W - DROP - 1;
    localparam HALF_W = 13;
    localparam PART_W = 2 * HALF_W;
    localparam SQUARE_W = 2 * PART_W;

    // ------------------------------------------------------------------------
    // Magnitude of the shifted components
    // ------------------------------------------------------------------------

    // The bits below DROP are shifted away, and the sums stay within
    // +/-2^41, so the magnitudes never reach the top bit.
    // verilator lint_off UNUSEDSIGNAL
    wire signed [ACC_W-DROP-1:0] shifted_re = lag_re[ACC_W-1:DROP];
    wire signed [ACC_W-DROP-1:0] shifted_im = lag_im[ACC_W-1:DROP];
    wire        [ACC_W-DROP-1:0] abs_re = shifted_re[ACC_W-DROP-1] ? -shifted_re : shifted_re;
    wire        [ACC_W-DROP-1:0] abs_im = shifted_im[ACC_W-DROP-1] ? -shifted_im : shifted_im;
    // verilator lint_on UNUSEDSIGNAL

    reg         [     MAG_W-1:0] mag_re_reg;
    reg         [     MAG_W-1:0] mag_im_reg;
    reg         [     LAG_W-1:0] lag_mag_reg;
    reg                          valid_mag_reg;

    always @(posedge clk) begin
        mag_re_reg  <= abs_re[MAG_W-1:0];
        mag_im_reg  <= abs_im[MAG_W-1:0];
        lag_mag_reg <= lag;
    end

    // ------------------------------------------------------------------------
    // Squares from 13-bit halves
    // ------------------------------------------------------------------------

    wire [HALF_W-1:0] re_high = mag_re_reg[MAG_W-1:HALF_W];
    wire [HALF_W-1:0] re_low = mag_re_reg[HALF_W-1:0];
    wire [HALF_W-1:0] im_high = mag_im_reg[MAG_W-1:HALF_W];
    wire [HALF_W-1:0] im_low = mag_im_reg[HALF_W-1:0];

    reg  [PART_W-1:0] re_hh_reg;
    reg  [PART_W-1:0] re_hl_reg;
    reg  [PART_W-1:0] re_ll_reg;
    reg  [PART_W-1:0] im_hh_reg;
    reg  [PART_W-1:0] im_hl_reg;
    reg  [PART_W-1:0] im_ll_reg;
    reg  [ LAG_W-1:0] lag_part_reg;
    reg               valid_part_reg;

    always @(posedge clk) begin
        re_hh_reg    <= re_high * re_high;
        re_hl_reg    <= re_high * re_low;
        re_ll_reg    <= re_low * re_low;
        im_hh_reg    <= im_high * im_high;
        im_hl_reg    <= im_high * im_low;
        im_ll_reg    <= im_low * im_low;
        lag_part_reg <= lag_mag_reg;
    end

    // high^2 and low^2 do not overlap, so they are joined without an adder
    wire [SQUARE_W-1:0] re_square = {re_hh_reg, re_ll_reg} +
        {{(SQUARE_W - PART_W - HALF_W - 1) {1'b0}}, re_hl_reg, {(HALF_W + 1) {1'b0}}};
    wire [SQUARE_W-1:0] im_square = {im_hh_reg, im_ll_reg} +
        {{(SQUARE_W - PART_W - HALF_W - 1) {1'b0}}, im_hl_reg, {(HALF_W + 1) {1'b0}}};

    reg [SQUARE_W-1:0] re_square_reg;
    reg [SQUARE_W-1:0] im_square_reg;
    reg [LAG_W-1:0] lag_square_reg;
    reg valid_square_reg;

    always @(posedge clk) begin
        re_square_reg  <= re_square;
        im_square_reg  <= im_square;
        lag_square_reg <= lag_part_reg;
    end

    reg [ CM_W-1:0] cm_reg;
    reg [LAG_W-1:0] lag_cm_reg;
    reg             valid_cm_reg;

    always @(posedge clk) begin
        cm_reg     <= re_square_reg + im_square_reg;
        lag_cm_reg <= lag_square_reg;
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            valid_mag_reg    <= 1'b0;
            valid_part_reg   <= 1'b0;
            valid_square_reg <= 1'b0;
            valid_cm_reg     <= 1'b0;
        end else begin
            valid_mag_reg    <= lag_valid;
            valid_part_reg   <= valid_mag_reg;
            valid_square_reg <= valid_part_reg;
            valid_cm_reg     <= valid_square_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Peak, lowest lag on a tie
    // ------------------------------------------------------------------------

    reg  [LAG_W-1:0] peak_lag_reg;
    reg  [ CM_W-1:0] peak_cm_reg;
    reg  [ CM_W-1:0] below_cm_reg;
    reg  [ CM_W-1:0] above_cm_reg;
    reg  [ CM_W-1:0] previous_cm_reg;
    reg              want_above_reg;

    wire             first = (lag_cm_reg == {LAG_W{1'b0}});
    wire             higher = first || (cm_reg > peak_cm_reg);

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            peak_lag_reg   <= {LAG_W{1'b0}};
            want_above_reg <= 1'b0;
        end else if (valid_cm_reg) begin
            if (higher) begin
                peak_lag_reg   <= lag_cm_reg;
                want_above_reg <= 1'b1;
            end else begin
                want_above_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (valid_cm_reg) begin
            previous_cm_reg <= cm_reg;
            if (higher) begin
                peak_cm_reg  <= cm_reg;
                below_cm_reg <= previous_cm_reg;
            end else if (want_above_reg) begin
                above_cm_reg <= cm_reg;
            end
        end
    end

    assign peak_lag = peak_lag_reg;
    assign peak_cm  = peak_cm_reg;
    assign below_cm = below_cm_reg;
    assign above_cm = above_cm_reg;

endmodule
