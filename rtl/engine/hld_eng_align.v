// ============================================================================
// hld_eng_align.v : delay, gain and error of a capture
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                      start,
    // the engine names this port for every unit
    // verilator lint_off SYMRSVDWORD
    input  wire                      abort,
    // verilator lint_on SYMRSVDWORD
    output wire                      busy,
    output wire                      done,
    output wire [`HLD_OUTCOME_W-1:0] result,

    // configuration and gain reference
    input  wire [           15:0] corr_min,
    input  wire [           15:0] gain_ref,
    input  wire                   gain_latch,
    output wire [           15:0] gain_out,
    output wire [`HLD_NMSE_W-1:0] nmse,

    // held loop delay of each path
    input  wire [            `HLD_PATH_SEL_W-1:0] path,
    input  wire [ `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode,
    input  wire [             `HLD_NUM_PATHS-1:0] quarantine_clear,
    output wire [`HLD_NUM_PATHS*`HLD_DELAY_W-1:0] held_delays,
    output wire [             `HLD_NUM_PATHS-1:0] held,

    // capture buffers, lane 0 and 1 of the transmit and observed windows
    output wire [                  3:0] buf_en,
    output wire [                  3:0] buf_wr,
    output wire [4*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [4*`HLD_BUF_DATA_W-1:0] buf_wdata,
    input  wire [4*`HLD_BUF_DATA_W-1:0] buf_rdata
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam INDEX_W = ADDR_W + 1;
    localparam STEP_W = 12;
    localparam LAG_W = `HLD_LAG_W;
    localparam GROUP_W = 3;
    localparam ACC_W = 43;
    localparam LAG_ENERGY_W = 42;
    localparam ENERGY_DROP = 16;
    localparam EU_W = LAG_ENERGY_W - ENERGY_DROP;
    localparam CM_W = 52;
    localparam CORR_W = 44;
    localparam ENERGY_W = 43;
    localparam ERROR_W = 18;
    localparam EE_W = 48;
    localparam GAIN_W = 18;
    localparam LOG_W = 14;
    localparam NMSE_W = `HLD_NMSE_W;
    localparam MUL_A_W = 32;
    localparam MUL_B_W = 52;
    localparam MUL_P_W = MUL_A_W + MUL_B_W;
    localparam CURVE_W = CM_W + 1;
    localparam DIVIDEND_W = CM_W + 6;
    localparam DIVISOR_W = CURVE_W + 2;
    localparam QUOTIENT_W = 5;
    localparam DELAY_W = `HLD_DELAY_W;
    localparam PATH_W = `HLD_PATH_SEL_W;
    localparam WAIT_W = 4;
    localparam NMSE_PROD_W = LOG_W + 11;

    localparam NUM_GROUP_LAGS = 16;
    localparam [GROUP_W-1:0] LAST_GROUP = 3'd4;
    localparam [LAG_W-1:0] MAX_LAG = `HLD_CORR_LAGS - 1;
    localparam [LAG_W-1:0] MIN_PEAK = 7'd4;
    localparam [LAG_W-1:0] MAX_PEAK = 7'd60;
    localparam [STEP_W-1:0] LAG_PRIME = NUM_GROUP_LAGS - 1;
    localparam [STEP_W-1:0] LAG_LAST = `HLD_CORR_LEN + NUM_GROUP_LAGS - 2;
    localparam [STEP_W-1:0] FILTER_PRIME = 7;
    localparam [STEP_W-1:0] PASS_LAST = `HLD_ALIGN_LEN + 6;
    localparam [STEP_W-1:0] ALIGN_LEN = `HLD_ALIGN_LEN;
    localparam [STEP_W-1:0] FILTER_BACK = 3;
    localparam [QUOTIENT_W-1:0] FRAC_LIMIT = 5'd16;
    localparam [9:0] DB_PER_OCTAVE = 10'd771;
    localparam signed [NMSE_PROD_W-9:0] NMSE_MAX = 32767;
    localparam signed [NMSE_PROD_W-9:0] NMSE_MIN = -32768;

    // Drains count the clocks from the last buffer request to the result
    localparam [WAIT_W-1:0] LAG_DRAIN = 4'd6;
    localparam [WAIT_W-1:0] PEAK_DRAIN = 4'd5;
    localparam [WAIT_W-1:0] PASS_DRAIN = 4'd10;
    localparam [WAIT_W-1:0] ERROR_DRAIN = 4'd3;

    localparam STATE_W = 5;
    localparam [STATE_W-1:0] ST_IDLE = 5'd0;
    localparam [STATE_W-1:0] ST_LAG = 5'd1;
    localparam [STATE_W-1:0] ST_LAG_DRAIN = 5'd2;
    localparam [STATE_W-1:0] ST_UNLOAD = 5'd3;
    localparam [STATE_W-1:0] ST_PEAK_DRAIN = 5'd4;
    localparam [STATE_W-1:0] ST_BOUNDS = 5'd5;
    localparam [STATE_W-1:0] ST_ENERGY_MUL = 5'd6;
    localparam [STATE_W-1:0] ST_CORR_MUL = 5'd7;
    localparam [STATE_W-1:0] ST_WEAK = 5'd8;
    localparam [STATE_W-1:0] ST_CURVE = 5'd9;
    localparam [STATE_W-1:0] ST_FRAC_DIV = 5'd10;
    localparam [STATE_W-1:0] ST_DELAY = 5'd11;
    localparam [STATE_W-1:0] ST_PASS = 5'd12;
    localparam [STATE_W-1:0] ST_PASS_DRAIN = 5'd13;
    localparam [STATE_W-1:0] ST_GAIN = 5'd14;
    localparam [STATE_W-1:0] ST_ERROR = 5'd15;
    localparam [STATE_W-1:0] ST_ERROR_DRAIN = 5'd16;
    localparam [STATE_W-1:0] ST_LOG = 5'd17;
    localparam [STATE_W-1:0] ST_NMSE = 5'd18;
    localparam [STATE_W-1:0] ST_FINISH = 5'd19;
    localparam [STATE_W-1:0] ST_FAULT = 5'd20;

    localparam SLOT_TX0 = 0;
    localparam SLOT_TX1 = 1;
    localparam SLOT_OBS0 = 2;
    localparam SLOT_OBS1 = 3;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg [STATE_W-1:0] state_reg;
    reg [STATE_W-1:0] state_next;
    reg busy_reg;
    reg done_reg;
    reg done_next;
    reg [`HLD_OUTCOME_W-1:0] result_reg;
    reg [`HLD_OUTCOME_W-1:0] result_next;
    reg [15:0] gain_out_reg;
    reg [15:0] gain_out_next;
    reg [NMSE_W-1:0] nmse_reg;
    reg [NMSE_W-1:0] nmse_next;

    reg [STEP_W-1:0] step_reg;
    reg [STEP_W-1:0] step_next;
    reg [GROUP_W-1:0] group_reg;
    reg [GROUP_W-1:0] group_next;
    reg [WAIT_W-1:0] wait_reg;
    reg [WAIT_W-1:0] wait_next;
    reg log_e_ready_reg;
    reg log_e_ready_next;
    reg log_u_ready_reg;
    reg log_u_ready_next;

    reg [15:0] corr_min_reg;
    reg [15:0] corr_min_next;
    reg [15:0] gain_ref_reg;
    reg [15:0] gain_ref_next;
    reg gain_latch_reg;
    reg gain_latch_next;
    reg [31:0] corr_square_reg;

    reg [CURVE_W-1:0] half_den_reg;
    reg [CURVE_W-1:0] half_den_next;
    reg [CURVE_W-1:0] slope_mag_reg;
    reg [CURVE_W-1:0] slope_mag_next;
    reg slope_neg_reg;
    reg slope_neg_next;
    reg [LAG_W-2:0] whole_reg;
    reg [LAG_W-2:0] whole_next;
    reg [4:0] frac_reg;
    reg [4:0] frac_next;
    reg [PATH_W-1:0] path_reg;
    reg [PATH_W-1:0] path_next;
    reg hold_update;
    reg signed [NMSE_PROD_W-1:0] nmse_product_reg;
    reg signed [NMSE_PROD_W-1:0] nmse_product_next;

    reg mul_start;
    reg [MUL_A_W-1:0] mul_a;
    reg [MUL_B_W-1:0] mul_b;
    reg div_start;
    reg gain_start;
    reg log_start;
    reg unload;
    reg unload_valid;
    reg lag_request;
    reg pass_request;

    // ------------------------------------------------------------------------
    // Unit results
    // ------------------------------------------------------------------------

    wire signed [ACC_W-1:0] lag_re;
    wire signed [ACC_W-1:0] lag_im;
    wire [LAG_ENERGY_W-1:0] tx_window_energy;
    wire [LAG_ENERGY_W-1:0] obs_window_energy;
    wire [LAG_W-1:0] peak_lag;
    wire [CM_W-1:0] peak_cm;
    wire [CM_W-1:0] below_cm;
    wire [CM_W-1:0] above_cm;
    wire mul_done;
    wire [MUL_P_W-1:0] mul_product;
    wire div_done;
    wire [QUOTIENT_W-1:0] div_quotient;
    wire aligned_valid;
    wire [IQ_W-1:0] aligned_sample;
    wire [IQ_W-1:0] aligned_tx;
    wire signed [CORR_W-1:0] corr_re;
    wire signed [CORR_W-1:0] corr_im;
    wire [ENERGY_W-1:0] aligned_energy;
    wire [ENERGY_W-1:0] tx_energy;
    wire error_valid;
    wire [2*ERROR_W-1:0] error_value;
    wire [EE_W-1:0] error_energy;
    wire gain_done;
    wire signed [GAIN_W-1:0] gain_re;
    wire signed [GAIN_W-1:0] gain_im;
    wire [15:0] gain_used;
    wire log_e_done;
    wire log_u_done;
    wire [LOG_W-1:0] log_e;
    wire [LOG_W-1:0] log_u;

    wire job_start = start & ~busy_reg;
    wire job_abort = abort & busy_reg;
    wire unit_clear = clear | job_abort;
    wire error_pass = (state_reg == ST_ERROR) || (state_reg == ST_ERROR_DRAIN);

    // ------------------------------------------------------------------------
    // Read requests
    // ------------------------------------------------------------------------

    // Lag group g pairs u(n) with y(n + 16g .. n + 16g + 15), so the observed
    // stream runs 15 samples ahead of the transmit stream. The filter pass
    // runs the observed stream Li - 3 + 7 samples ahead.
    wire [LAG_W-1:0] group_lag = {group_reg, 4'b0000};
    wire [STEP_W-1:0] lag_obs_index = {{(STEP_W - LAG_W) {1'b0}}, group_lag} + step_reg;
    wire [STEP_W-1:0] lag_tx_index = step_reg - LAG_PRIME;
    wire [STEP_W-1:0] pass_obs_index = ({{(STEP_W - LAG_W + 1) {1'b0}}, whole_reg} - FILTER_BACK) +
        step_reg;
    wire [STEP_W-1:0] pass_tx_index = step_reg - FILTER_PRIME;
    wire lag_tx_valid = (step_reg >= LAG_PRIME);
    wire pass_tx_valid = (step_reg >= FILTER_PRIME);

    wire [STEP_W-1:0] obs_index = lag_request ? lag_obs_index : pass_obs_index;
    wire [STEP_W-1:0] tx_index = lag_request ? lag_tx_index : pass_tx_index;
    wire tx_valid = lag_request ? lag_tx_valid : pass_tx_valid;
    wire read_request = lag_request | pass_request;

    // ------------------------------------------------------------------------
    // Request tags, three clocks to the registered read data
    // ------------------------------------------------------------------------

    localparam TAG_DEPTH = 3;

    reg [TAG_DEPTH:0] tag_valid_reg;
    reg [TAG_DEPTH:0] tag_lag_reg;
    reg [TAG_DEPTH:0] tag_obs_lane_reg;
    reg [TAG_DEPTH:0] tag_tx_lane_reg;
    reg [TAG_DEPTH:0] tag_pair_reg;
    reg [TAG_DEPTH:0] tag_tx_energy_reg;
    reg [TAG_DEPTH:0] tag_obs_energy_reg;

    always @(posedge clk) begin
        if (!rst_n || unit_clear) begin
            tag_valid_reg      <= {(TAG_DEPTH + 1) {1'b0}};
            tag_lag_reg        <= {(TAG_DEPTH + 1) {1'b0}};
            tag_obs_lane_reg   <= {(TAG_DEPTH + 1) {1'b0}};
            tag_tx_lane_reg    <= {(TAG_DEPTH + 1) {1'b0}};
            tag_pair_reg       <= {(TAG_DEPTH + 1) {1'b0}};
            tag_tx_energy_reg  <= {(TAG_DEPTH + 1) {1'b0}};
            tag_obs_energy_reg <= {(TAG_DEPTH + 1) {1'b0}};
        end else begin
            tag_valid_reg <= {tag_valid_reg[TAG_DEPTH-1:0], read_request};
            tag_lag_reg <= {tag_lag_reg[TAG_DEPTH-1:0], lag_request};
            tag_obs_lane_reg <= {tag_obs_lane_reg[TAG_DEPTH-1:0], obs_index[0]};
            tag_tx_lane_reg <= {tag_tx_lane_reg[TAG_DEPTH-1:0], tx_index[0]};
            tag_pair_reg <= {tag_pair_reg[TAG_DEPTH-1:0], read_request & tx_valid};
            tag_tx_energy_reg <= {
                tag_tx_energy_reg[TAG_DEPTH-1:0], lag_request & tx_valid & (group_reg == 3'd0)
            };
            tag_obs_energy_reg <= {
                tag_obs_energy_reg[TAG_DEPTH-1:0], lag_request & tx_valid & (group_reg == 3'd2)
            };
        end
    end

    // ------------------------------------------------------------------------
    // Read data
    // ------------------------------------------------------------------------

    reg     [IQ_W-1:0] rdata_reg[0:3];

    integer            slot;
    always @(posedge clk) begin
        for (slot = 0; slot < 4; slot = slot + 1) begin
            rdata_reg[slot] <= buf_rdata[slot*DATA_W+:IQ_W];
        end
    end

    wire [IQ_W-1:0] obs_sample = tag_obs_lane_reg[TAG_DEPTH] ? rdata_reg[SLOT_OBS1] :
        rdata_reg[SLOT_OBS0];
    wire [IQ_W-1:0] tx_sample = tag_tx_lane_reg[TAG_DEPTH] ? rdata_reg[SLOT_TX1] :
        rdata_reg[SLOT_TX0];
    wire lag_shift = tag_valid_reg[TAG_DEPTH] & tag_lag_reg[TAG_DEPTH];
    wire pass_shift = tag_valid_reg[TAG_DEPTH] & ~tag_lag_reg[TAG_DEPTH];

    // ------------------------------------------------------------------------
    // Lag search
    // ------------------------------------------------------------------------

    hld_eng_align_lag #(
        .NUM_LAGS(NUM_GROUP_LAGS),
        .ACC_W   (ACC_W),
        .ENERGY_W(LAG_ENERGY_W)
    ) u_lag (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (unit_clear),
        .restart       (job_start),
        .shift         (lag_shift),
        .obs_sample    (obs_sample),
        .tx_sample     (tx_sample),
        .accumulate    (tag_pair_reg[TAG_DEPTH]),
        .tx_energy     (tag_tx_energy_reg[TAG_DEPTH]),
        .obs_energy    (tag_obs_energy_reg[TAG_DEPTH]),
        .unload        (unload),
        .lag_re        (lag_re),
        .lag_im        (lag_im),
        .tx_energy_sum (tx_window_energy),
        .obs_energy_sum(obs_window_energy)
    );

    hld_eng_align_peak #(
        .ACC_W(ACC_W),
        .LAG_W(LAG_W),
        .CM_W (CM_W)
    ) u_peak (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (unit_clear),
        .lag_valid(unload_valid),
        .lag      (group_lag + {3'b000, step_reg[3:0]}),
        .lag_re   (lag_re),
        .lag_im   (lag_im),
        .peak_lag (peak_lag),
        .peak_cm  (peak_cm),
        .below_cm (below_cm),
        .above_cm (above_cm)
    );

    // ------------------------------------------------------------------------
    // Peak checks and fractional delay
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        corr_square_reg <= corr_min_reg * corr_min_reg;
    end

    // The low energy bits are shifted away
    // verilator lint_off UNUSEDSIGNAL
    wire [LAG_ENERGY_W-1:0] tx_energy_full = tx_window_energy;
    wire [LAG_ENERGY_W-1:0] obs_energy_full = obs_window_energy;
    // verilator lint_on UNUSEDSIGNAL
    wire [        EU_W-1:0] eu = tx_energy_full[LAG_ENERGY_W-1:ENERGY_DROP];
    wire [        EU_W-1:0] ey = obs_energy_full[LAG_ENERGY_W-1:ENERGY_DROP];

    wire                    peak_weak = ({peak_cm, 32'h0000_0000} < mul_product);

    hld_eng_align_mul #(
        .A_W(MUL_A_W),
        .B_W(MUL_B_W)
    ) u_mul (
        .clk    (clk),
        .rst_n  (rst_n),
        .start  (mul_start),
        .a      (mul_a),
        .b      (mul_b),
        // verilator lint_off PINCONNECTEMPTY
        // completion is taken from done
        .busy   (),
        // verilator lint_on PINCONNECTEMPTY
        .done   (mul_done),
        .product(mul_product)
    );

    wire [DIVIDEND_W-1:0] frac_dividend = {slope_mag_reg[CM_W-1:0], 6'b000000} +
        {{(DIVIDEND_W - CURVE_W - 1) {1'b0}}, half_den_reg, 1'b0};
    wire [DIVISOR_W-1:0] frac_divisor = {half_den_reg, 2'b00};

    hld_seq_divider #(
        .DIVIDEND_W(DIVIDEND_W),
        .DIVISOR_W (DIVISOR_W),
        .QUOTIENT_W(QUOTIENT_W)
    ) u_divider (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (div_start),
        .dividend(frac_dividend),
        .divisor (frac_divisor),
        // verilator lint_off PINCONNECTEMPTY
        // completion is taken from done
        .busy    (),
        // verilator lint_on PINCONNECTEMPTY
        .done    (div_done),
        .quotient(div_quotient)
    );

    wire [QUOTIENT_W-1:0] frac_mag = (div_quotient > FRAC_LIMIT) ? FRAC_LIMIT : div_quotient;
    wire [DELAY_W-1:0] delay_base = {peak_lag[LAG_W-2:0], 5'b00000};
    wire [DELAY_W-1:0] delay_step = {{(DELAY_W - QUOTIENT_W) {1'b0}}, frac_mag};
    wire [DELAY_W-1:0] delay = (half_den_reg == {CURVE_W{1'b0}}) ? delay_base :
        slope_neg_reg ? delay_base - delay_step : delay_base + delay_step;

    // ------------------------------------------------------------------------
    // Held delay
    // ------------------------------------------------------------------------

    wire use_held;
    wire [DELAY_W-1:0] held_delay;

    hld_eng_align_hold u_hold (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .mode            (mode),
        .quarantine_clear(quarantine_clear),
        .path            (path_reg),
        .peak_lag        (peak_lag),
        .update          (hold_update),
        .estimate        (delay),
        .use_held        (use_held),
        .held_delay      (held_delay),
        .delays          (held_delays),
        .held            (held)
    );

    wire [DELAY_W-1:0] delay_used = use_held ? held_delay : delay;

    // ------------------------------------------------------------------------
    // Filter, gain sums and error
    // ------------------------------------------------------------------------

    hld_eng_align_filter u_filter (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (unit_clear),
        .frac       (frac_reg),
        .shift      (pass_shift),
        .tap_valid  (tag_pair_reg[TAG_DEPTH]),
        .obs_sample (obs_sample),
        .tx_sample  (tx_sample),
        .out_valid  (aligned_valid),
        .out_aligned(aligned_sample),
        .out_tx     (aligned_tx)
    );

    hld_eng_align_error #(
        .CORR_W  (CORR_W),
        .ENERGY_W(ENERGY_W),
        .ERROR_W (ERROR_W),
        .EE_W    (EE_W),
        .GAIN_W  (GAIN_W)
    ) u_error (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (unit_clear),
        .restart       (job_start),
        .in_valid      (aligned_valid),
        .in_aligned    (aligned_sample),
        .in_tx         (aligned_tx),
        .error_pass    (error_pass),
        .gain_re       (gain_re),
        .gain_im       (gain_im),
        .corr_re       (corr_re),
        .corr_im       (corr_im),
        .aligned_energy(aligned_energy),
        .tx_energy     (tx_energy),
        .error_valid   (error_valid),
        .error_value   (error_value),
        .error_energy  (error_energy)
    );

    hld_eng_align_gain #(
        .CORR_W  (CORR_W),
        .ENERGY_W(ENERGY_W),
        .GAIN_W  (GAIN_W)
    ) u_gain (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (unit_clear),
        .start         (gain_start),
        .corr_re       (corr_re),
        .corr_im       (corr_im),
        .aligned_energy(aligned_energy),
        .gain_ref      (gain_ref_reg),
        .gain_latch    (gain_latch_reg),
        .done          (gain_done),
        .gain_re       (gain_re),
        .gain_im       (gain_im),
        .gain_used     (gain_used)
    );

    // ------------------------------------------------------------------------
    // Error write-back
    // ------------------------------------------------------------------------

    // The read stream alternates lanes every clock and so do the errors.
    // When the first error meets a read of its own lane, every error is
    // held one clock so that each write finds its lane free.
    reg                 late_reg;
    reg                 late_next;
    reg [   STEP_W-1:0] written_reg;
    reg [   STEP_W-1:0] written_next;
    reg                 held_valid_reg;
    reg [2*ERROR_W-1:0] held_value_reg;

    always @(posedge clk) begin
        held_value_reg <= error_value;
    end

    always @(posedge clk) begin
        if (!rst_n || unit_clear) begin
            held_valid_reg <= 1'b0;
        end else begin
            held_valid_reg <= error_valid;
        end
    end

    wire write_lane = written_reg[0];
    wire read_lane = obs_index[0];
    wire                 first_clash = (written_reg == {STEP_W{1'b0}}) && error_valid &&
        read_request && (read_lane == write_lane);
    wire write_late = late_reg | first_clash;
    wire write_valid = write_late ? held_valid_reg : error_valid;
    wire [2*ERROR_W-1:0] write_value = write_late ? held_value_reg : error_value;

    // ------------------------------------------------------------------------
    // Log of the energies and NMSE
    // ------------------------------------------------------------------------

    hld_eng_align_log #(
        .VALUE_W(EE_W),
        .LOG_W  (LOG_W)
    ) u_log_error (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (unit_clear),
        .start    (log_start),
        .value    (error_energy),
        .done     (log_e_done),
        .log_value(log_e)
    );

    hld_eng_align_log #(
        .VALUE_W(EE_W),
        .LOG_W  (LOG_W)
    ) u_log_tx (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (unit_clear),
        .start    (log_start),
        .value    ({{(EE_W - ENERGY_W) {1'b0}}, tx_energy}),
        .done     (log_u_done),
        .log_value(log_u)
    );

    wire signed [LOG_W:0] log_difference = {1'b0, log_e} - {1'b0, log_u};
    wire signed [NMSE_PROD_W-1:0] nmse_product = log_difference * $signed({1'b0, DB_PER_OCTAVE});
    // verilator lint_off UNUSEDSIGNAL
    wire signed [NMSE_PROD_W-1:0] nmse_shifted = nmse_product_reg >>> 8;
    // verilator lint_on UNUSEDSIGNAL
    wire signed [NMSE_PROD_W-9:0] nmse_scaled = nmse_shifted[NMSE_PROD_W-9:0];
    wire [NMSE_W-1:0] nmse_saturated = (nmse_scaled > NMSE_MAX) ? NMSE_MAX[NMSE_W-1:0] :
        (nmse_scaled < NMSE_MIN) ? NMSE_MIN[NMSE_W-1:0] : nmse_scaled[NMSE_W-1:0];

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------

    always @* begin
        state_next        = state_reg;
        done_next         = 1'b0;
        result_next       = result_reg;
        gain_out_next     = gain_out_reg;
        nmse_next         = nmse_reg;
        step_next         = step_reg;
        group_next        = group_reg;
        wait_next         = wait_reg;
        log_e_ready_next  = log_e_ready_reg;
        log_u_ready_next  = log_u_ready_reg;
        corr_min_next     = corr_min_reg;
        gain_ref_next     = gain_ref_reg;
        gain_latch_next   = gain_latch_reg;
        half_den_next     = half_den_reg;
        slope_mag_next    = slope_mag_reg;
        slope_neg_next    = slope_neg_reg;
        whole_next        = whole_reg;
        frac_next         = frac_reg;
        path_next         = path_reg;
        hold_update       = 1'b0;
        nmse_product_next = nmse_product_reg;
        late_next         = late_reg;
        written_next      = written_reg;
        mul_start         = 1'b0;
        mul_a             = {MUL_A_W{1'b0}};
        mul_b             = {MUL_B_W{1'b0}};
        div_start         = 1'b0;
        gain_start        = 1'b0;
        log_start         = 1'b0;
        unload            = 1'b0;
        unload_valid      = 1'b0;
        lag_request       = 1'b0;
        pass_request      = 1'b0;

        case (state_reg)
            ST_IDLE: begin
                if (job_start) begin
                    corr_min_next   = corr_min;
                    gain_ref_next   = gain_ref;
                    gain_latch_next = gain_latch;
                    path_next       = path;
                    group_next      = {GROUP_W{1'b0}};
                    step_next       = {STEP_W{1'b0}};
                    state_next      = ST_LAG;
                end
            end

            // lag groups
            ST_LAG: begin
                lag_request = 1'b1;
                step_next   = step_reg + 1'b1;
                if (step_reg == LAG_LAST) begin
                    wait_next  = LAG_DRAIN;
                    state_next = ST_LAG_DRAIN;
                end
            end

            ST_LAG_DRAIN: begin
                wait_next = wait_reg - 1'b1;
                if (wait_reg == {WAIT_W{1'b0}}) begin
                    step_next  = {STEP_W{1'b0}};
                    state_next = ST_UNLOAD;
                end
            end

            ST_UNLOAD: begin
                unload       = 1'b1;
                unload_valid = (group_lag + {3'b000, step_reg[3:0]}) <= MAX_LAG;
                step_next    = step_reg + 1'b1;
                if (step_reg[3:0] == 4'd15) begin
                    step_next = {STEP_W{1'b0}};
                    if (group_reg == LAST_GROUP) begin
                        wait_next  = PEAK_DRAIN;
                        state_next = ST_PEAK_DRAIN;
                    end else begin
                        group_next = group_reg + 1'b1;
                        state_next = ST_LAG;
                    end
                end
            end

            ST_PEAK_DRAIN: begin
                wait_next = wait_reg - 1'b1;
                if (wait_reg == {WAIT_W{1'b0}}) begin
                    state_next = ST_BOUNDS;
                end
            end

            // edge and peak_weak-peak checks
            ST_BOUNDS: begin
                if (peak_lag < MIN_PEAK || peak_lag > MAX_PEAK) begin
                    state_next = ST_FAULT;
                end else begin
                    mul_start  = 1'b1;
                    mul_a      = {{(MUL_A_W - EU_W) {1'b0}}, eu};
                    mul_b      = {{(MUL_B_W - EU_W) {1'b0}}, ey};
                    state_next = ST_ENERGY_MUL;
                end
            end

            ST_ENERGY_MUL: begin
                if (mul_done) begin
                    mul_start  = 1'b1;
                    mul_a      = corr_square_reg;
                    mul_b      = mul_product[MUL_B_W-1:0];
                    state_next = ST_CORR_MUL;
                end
            end

            ST_CORR_MUL: begin
                if (mul_done) begin
                    state_next = ST_WEAK;
                end
            end

            ST_WEAK: begin
                half_den_next = {peak_cm, 1'b0} - {1'b0, below_cm} - {1'b0, above_cm};
                if (above_cm >= below_cm) begin
                    slope_mag_next = {1'b0, above_cm - below_cm};
                    slope_neg_next = 1'b0;
                end else begin
                    slope_mag_next = {1'b0, below_cm - above_cm};
                    slope_neg_next = 1'b1;
                end
                if (peak_weak) begin
                    state_next = ST_FAULT;
                end else begin
                    state_next = ST_CURVE;
                end
            end

            ST_CURVE: begin
                if (half_den_reg != {CURVE_W{1'b0}}) begin
                    div_start = 1'b1;
                end
                state_next = ST_FRAC_DIV;
            end

            ST_FRAC_DIV: begin
                if (div_done || half_den_reg == {CURVE_W{1'b0}}) begin
                    hold_update = ~job_abort;
                    whole_next  = delay_used[DELAY_W-1:5];
                    frac_next   = delay_used[4:0];
                    state_next  = ST_DELAY;
                end
            end

            // one clock for the filter taps to load
            ST_DELAY: begin
                step_next  = {STEP_W{1'b0}};
                state_next = ST_PASS;
            end

            // gain pass
            ST_PASS: begin
                pass_request = 1'b1;
                step_next    = step_reg + 1'b1;
                if (step_reg == PASS_LAST) begin
                    wait_next  = PASS_DRAIN;
                    state_next = ST_PASS_DRAIN;
                end
            end

            ST_PASS_DRAIN: begin
                wait_next = wait_reg - 1'b1;
                if (wait_reg == {WAIT_W{1'b0}}) begin
                    gain_start = 1'b1;
                    state_next = ST_GAIN;
                end
            end

            ST_GAIN: begin
                if (gain_done) begin
                    step_next    = {STEP_W{1'b0}};
                    late_next    = 1'b0;
                    written_next = {STEP_W{1'b0}};
                    state_next   = ST_ERROR;
                end
            end

            // error pass
            ST_ERROR: begin
                pass_request = 1'b1;
                step_next    = step_reg + 1'b1;
                if (step_reg == PASS_LAST) begin
                    state_next = ST_ERROR_DRAIN;
                end
            end

            ST_ERROR_DRAIN: begin
                if (written_reg == ALIGN_LEN) begin
                    wait_next = wait_reg - 1'b1;
                    if (wait_reg == {WAIT_W{1'b0}}) begin
                        log_start        = 1'b1;
                        log_e_ready_next = 1'b0;
                        log_u_ready_next = 1'b0;
                        state_next       = ST_LOG;
                    end
                end else begin
                    wait_next = ERROR_DRAIN;
                end
            end

            ST_LOG: begin
                if (log_e_done) begin
                    log_e_ready_next = 1'b1;
                end
                if (log_u_done) begin
                    log_u_ready_next = 1'b1;
                end
                if ((log_e_ready_reg || log_e_done) && (log_u_ready_reg || log_u_done)) begin
                    state_next = ST_NMSE;
                end
            end

            ST_NMSE: begin
                nmse_product_next = nmse_product;
                state_next        = ST_FINISH;
            end

            ST_FINISH: begin
                nmse_next     = nmse_saturated;
                gain_out_next = gain_used;
                result_next   = `HLD_OUT_NONE;
                done_next     = 1'b1;
                state_next    = ST_IDLE;
            end

            ST_FAULT: begin
                result_next = `HLD_OUT_ALIGNMENT;
                done_next   = 1'b1;
                state_next  = ST_IDLE;
            end

            default: begin
                state_next = ST_IDLE;
            end
        endcase

        // write-back bookkeeping
        if (error_pass) begin
            if (first_clash) begin
                late_next = 1'b1;
            end
            if (write_valid) begin
                written_next = written_reg + 1'b1;
            end
        end

        if (job_abort) begin
            state_next = ST_IDLE;
            done_next  = 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Buffer requests
    // ------------------------------------------------------------------------

    reg  [       3:0] buf_en_reg;
    reg  [       3:0] buf_wr_reg;
    reg  [ADDR_W-1:0] buf_addr_reg                                                 [0:3];
    reg  [DATA_W-1:0] write_data_reg;

    wire              issue_read = read_request & ~job_abort & ~clear;
    wire              issue_write = error_pass & write_valid & ~job_abort & ~clear;
    wire [ADDR_W-1:0] obs_word = obs_index[INDEX_W-1:1];
    wire [ADDR_W-1:0] tx_word = tx_index[INDEX_W-1:1];
    wire [ADDR_W-1:0] write_word = written_reg[INDEX_W-1:1];

    always @(posedge clk) begin
        if (!rst_n) begin
            buf_en_reg <= 4'b0000;
            buf_wr_reg <= 4'b0000;
        end else begin
            buf_en_reg[SLOT_TX0]  <= issue_read & tx_valid & ~tx_index[0];
            buf_en_reg[SLOT_TX1]  <= issue_read & tx_valid & tx_index[0];
            buf_en_reg[SLOT_OBS0] <= (issue_read & ~obs_index[0]) | (issue_write & ~write_lane);
            buf_en_reg[SLOT_OBS1] <= (issue_read & obs_index[0]) | (issue_write & write_lane);
            buf_wr_reg[SLOT_TX0]  <= 1'b0;
            buf_wr_reg[SLOT_TX1]  <= 1'b0;
            buf_wr_reg[SLOT_OBS0] <= issue_write & ~write_lane;
            buf_wr_reg[SLOT_OBS1] <= issue_write & write_lane;
        end
    end

    always @(posedge clk) begin
        buf_addr_reg[SLOT_TX0]  <= tx_word;
        buf_addr_reg[SLOT_TX1]  <= tx_word;
        buf_addr_reg[SLOT_OBS0] <= (issue_write & ~write_lane) ? write_word : obs_word;
        buf_addr_reg[SLOT_OBS1] <= (issue_write & write_lane) ? write_word : obs_word;
        write_data_reg          <= {{(DATA_W - 2 * ERROR_W) {1'b0}}, write_value};
    end

    assign buf_en = buf_en_reg;
    assign buf_wr = buf_wr_reg;
    assign buf_addr = {
        buf_addr_reg[SLOT_OBS1],
        buf_addr_reg[SLOT_OBS0],
        buf_addr_reg[SLOT_TX1],
        buf_addr_reg[SLOT_TX0]
    };
    assign buf_wdata = {write_data_reg, write_data_reg, {(2 * DATA_W) {1'b0}}};

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            state_reg       <= ST_IDLE;
            busy_reg        <= 1'b0;
            done_reg        <= 1'b0;
            result_reg      <= `HLD_OUT_NONE;
            gain_out_reg    <= 16'd0;
            nmse_reg        <= {NMSE_W{1'b0}};
            step_reg        <= {STEP_W{1'b0}};
            group_reg       <= {GROUP_W{1'b0}};
            wait_reg        <= {WAIT_W{1'b0}};
            log_e_ready_reg <= 1'b0;
            log_u_ready_reg <= 1'b0;
            late_reg        <= 1'b0;
            written_reg     <= {STEP_W{1'b0}};
            path_reg        <= {PATH_W{1'b0}};
        end else begin
            state_reg       <= state_next;
            busy_reg        <= (state_next != ST_IDLE);
            done_reg        <= done_next;
            result_reg      <= result_next;
            gain_out_reg    <= gain_out_next;
            nmse_reg        <= nmse_next;
            step_reg        <= step_next;
            group_reg       <= group_next;
            wait_reg        <= wait_next;
            log_e_ready_reg <= log_e_ready_next;
            log_u_ready_reg <= log_u_ready_next;
            late_reg        <= late_next;
            written_reg     <= written_next;
            path_reg        <= path_next;
        end
    end

    always @(posedge clk) begin
        corr_min_reg     <= corr_min_next;
        gain_ref_reg     <= gain_ref_next;
        gain_latch_reg   <= gain_latch_next;
        half_den_reg     <= half_den_next;
        slope_mag_reg    <= slope_mag_next;
        slope_neg_reg    <= slope_neg_next;
        whole_reg        <= whole_next;
        frac_reg         <= frac_next;
        nmse_product_reg <= nmse_product_next;
    end

    assign busy     = busy_reg;
    assign done     = done_reg;
    assign result   = result_reg;
    assign gain_out = gain_out_reg;
    assign nmse     = nmse_reg;

endmodule
