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
    input  wire [`HLD_CORR_MIN_W-1:0] corr_min,
    input  wire [    `HLD_GAIN_W-1:0] gain_ref,
    input  wire                       gain_latch,
    output wire [    `HLD_GAIN_W-1:0] gain_out,
    output wire [    `HLD_NMSE_W-1:0] nmse,

    // held loop delay of each path
    input  wire [            `HLD_PATH_SEL_W-1:0] path,
    input  wire [ `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode,
    input  wire [             `HLD_NUM_PATHS-1:0] quarantine_clear,
    output wire [`HLD_NUM_PATHS*`HLD_DELAY_W-1:0] held_delays,
    output wire [             `HLD_NUM_PATHS-1:0] held,

    // capture buffers, lane 0 and 1 of the transmit and observed windows
    output wire [                `HLD_BUF_SLOTS-1:0] buf_en,
    output wire [                `HLD_BUF_SLOTS-1:0] buf_wr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_wdata,
    input  wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_rdata
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------

    localparam IQ_W = `HLD_IQ_W;
    localparam GAIN_REF_W = `HLD_GAIN_W;
    localparam FRAC_W = `HLD_FRAC_W;
    localparam STEP_W = 12;
    localparam LAG_W = `HLD_LAG_W;
    localparam GROUP_W = 3;
    localparam ACC_W = 43;
    localparam LAG_ENERGY_W = 42;
    localparam CM_W = 52;
    localparam CORR_W = 44;
    localparam ENERGY_W = 43;
    localparam ERROR_W = 18;
    localparam EE_W = 48;
    localparam GAIN_W = 18;
    localparam LOG_W = 14;
    localparam MUL_A_W = 2 * `HLD_CORR_MIN_W;
    localparam MUL_B_W = 52;
    localparam MUL_P_W = MUL_A_W + MUL_B_W;
    localparam CURVE_W = CM_W + 1;
    localparam DIVIDEND_W = CM_W + 6;
    localparam DIVISOR_W = CURVE_W + 2;
    localparam QUOTIENT_W = 5;
    localparam DELAY_W = `HLD_DELAY_W;
    localparam PATH_W = `HLD_PATH_SEL_W;

    localparam NUM_GROUP_LAGS = 16;
    localparam GROUP_SHIFT = 4;

    // ------------------------------------------------------------------------
    // Sequencer outputs and unit results
    // ------------------------------------------------------------------------

    wire                           job_start;
    wire                           job_abort;
    wire                           unit_clear;
    wire        [  GAIN_REF_W-1:0] job_gain_ref;
    wire                           job_gain_latch;
    wire        [      PATH_W-1:0] job_path;
    wire        [      STEP_W-1:0] step;
    wire        [     GROUP_W-1:0] group;
    wire        [       LAG_W-1:0] unload_lag;
    wire        [       LAG_W-2:0] whole;
    wire        [      FRAC_W-1:0] frac;
    wire                           lag_request;
    wire                           pass_request;
    wire                           unload;
    wire                           unload_valid;
    wire                           error_pass;
    wire                           late;
    wire        [      STEP_W-1:0] written;
    wire                           first_clash;
    wire                           write_valid;
    wire                           hold_update;
    wire                           mul_start;
    wire        [     MUL_A_W-1:0] mul_a;
    wire        [     MUL_B_W-1:0] mul_b;
    wire                           div_start;
    wire                           flat_peak;
    wire                           slope_neg;
    wire        [     DELAY_W-1:0] delay_used;
    wire                           gain_start;
    wire                           log_start;

    wire        [        IQ_W-1:0] obs_sample;
    wire        [        IQ_W-1:0] tx_sample;
    wire                           lag_shift;
    wire                           pass_shift;
    wire                           pair_valid;
    wire                           tx_energy_valid;
    wire                           obs_energy_valid;
    wire        [  DIVIDEND_W-1:0] frac_dividend;
    wire        [   DIVISOR_W-1:0] frac_divisor;
    wire        [     DELAY_W-1:0] delay;
    wire                           use_held;
    wire        [     DELAY_W-1:0] held_delay;

    wire signed [       ACC_W-1:0] lag_re;
    wire signed [       ACC_W-1:0] lag_im;
    wire        [LAG_ENERGY_W-1:0] tx_window_energy;
    wire        [LAG_ENERGY_W-1:0] obs_window_energy;
    wire        [       LAG_W-1:0] peak_lag;
    wire        [        CM_W-1:0] peak_cm;
    wire        [        CM_W-1:0] below_cm;
    wire        [        CM_W-1:0] above_cm;
    wire                           mul_done;
    wire        [     MUL_P_W-1:0] mul_product;
    wire                           div_done;
    wire        [  QUOTIENT_W-1:0] div_quotient;
    wire                           aligned_valid;
    wire        [        IQ_W-1:0] aligned_sample;
    wire        [        IQ_W-1:0] aligned_tx;
    wire signed [      CORR_W-1:0] corr_re;
    wire signed [      CORR_W-1:0] corr_im;
    wire        [    ENERGY_W-1:0] aligned_energy;
    wire        [    ENERGY_W-1:0] tx_energy;
    wire                           error_valid;
    wire        [   2*ERROR_W-1:0] error_value;
    wire        [        EE_W-1:0] error_energy;
    wire                           gain_done;
    wire signed [      GAIN_W-1:0] gain_re;
    wire signed [      GAIN_W-1:0] gain_im;
    wire        [  GAIN_REF_W-1:0] gain_used;
    wire                           log_e_done;
    wire                           log_u_done;
    wire        [       LOG_W-1:0] log_e;
    wire        [       LOG_W-1:0] log_u;

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------

    hld_eng_align_seq #(
        .STEP_W      (STEP_W),
        .GROUP_W     (GROUP_W),
        .GROUP_SHIFT (GROUP_SHIFT),
        .LAG_ENERGY_W(LAG_ENERGY_W),
        .CM_W        (CM_W),
        .MUL_B_W     (MUL_B_W),
        .LOG_W       (LOG_W)
    ) u_seq (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .start         (start),
        .abort         (abort),
        .busy          (busy),
        .done          (done),
        .result        (result),
        .job_start     (job_start),
        .job_abort     (job_abort),
        .unit_clear    (unit_clear),
        .corr_min      (corr_min),
        .gain_ref      (gain_ref),
        .gain_latch    (gain_latch),
        .path          (path),
        .job_gain_ref  (job_gain_ref),
        .job_gain_latch(job_gain_latch),
        .job_path      (job_path),
        .step          (step),
        .group         (group),
        .unload_lag    (unload_lag),
        .whole         (whole),
        .frac          (frac),
        .lag_request   (lag_request),
        .pass_request  (pass_request),
        .unload        (unload),
        .unload_valid  (unload_valid),
        .error_pass    (error_pass),
        .late          (late),
        .written       (written),
        .first_clash   (first_clash),
        .write_valid   (write_valid),
        .tx_energy_sum (tx_window_energy),
        .obs_energy_sum(obs_window_energy),
        .peak_lag      (peak_lag),
        .peak_cm       (peak_cm),
        .below_cm      (below_cm),
        .above_cm      (above_cm),
        .mul_start     (mul_start),
        .mul_a         (mul_a),
        .mul_b         (mul_b),
        .mul_done      (mul_done),
        .mul_product   (mul_product),
        .div_start     (div_start),
        .div_done      (div_done),
        .frac_dividend (frac_dividend),
        .frac_divisor  (frac_divisor),
        .flat_peak     (flat_peak),
        .slope_neg     (slope_neg),
        .hold_update   (hold_update),
        .delay_used    (delay_used),
        .gain_start    (gain_start),
        .gain_done     (gain_done),
        .gain_used     (gain_used),
        .gain_out      (gain_out),
        .log_start     (log_start),
        .log_e_done    (log_e_done),
        .log_u_done    (log_u_done),
        .log_e         (log_e),
        .log_u         (log_u),
        .nmse          (nmse)
    );

    // ------------------------------------------------------------------------
    // Buffer access and delay estimate
    // ------------------------------------------------------------------------

    hld_eng_align_buffer #(
        .STEP_W        (STEP_W),
        .GROUP_W       (GROUP_W),
        .GROUP_SHIFT   (GROUP_SHIFT),
        .NUM_GROUP_LAGS(NUM_GROUP_LAGS),
        .ERROR_W       (ERROR_W),
        .QUOTIENT_W    (QUOTIENT_W)
    ) u_buffer (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .unit_clear      (unit_clear),
        .job_abort       (job_abort),
        .step            (step),
        .group           (group),
        .whole           (whole),
        .lag_request     (lag_request),
        .pass_request    (pass_request),
        .error_pass      (error_pass),
        .late            (late),
        .written         (written),
        .first_clash     (first_clash),
        .write_valid     (write_valid),
        .obs_sample      (obs_sample),
        .tx_sample       (tx_sample),
        .lag_shift       (lag_shift),
        .pass_shift      (pass_shift),
        .pair_valid      (pair_valid),
        .tx_energy_valid (tx_energy_valid),
        .obs_energy_valid(obs_energy_valid),
        .error_valid     (error_valid),
        .error_value     (error_value),
        .flat_peak       (flat_peak),
        .slope_neg       (slope_neg),
        .div_quotient    (div_quotient),
        .peak_lag        (peak_lag),
        .use_held        (use_held),
        .held_delay      (held_delay),
        .delay           (delay),
        .delay_used      (delay_used),
        .buf_en          (buf_en),
        .buf_wr          (buf_wr),
        .buf_addr        (buf_addr),
        .buf_wdata       (buf_wdata),
        .buf_rdata       (buf_rdata)
    );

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
        .accumulate    (pair_valid),
        .tx_energy     (tx_energy_valid),
        .obs_energy    (obs_energy_valid),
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
        .lag      (unload_lag),
        .lag_re   (lag_re),
        .lag_im   (lag_im),
        .peak_lag (peak_lag),
        .peak_cm  (peak_cm),
        .below_cm (below_cm),
        .above_cm (above_cm)
    );

    // ------------------------------------------------------------------------
    // Multiplier and fractional delay
    // ------------------------------------------------------------------------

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

    // ------------------------------------------------------------------------
    // Held delay
    // ------------------------------------------------------------------------

    hld_eng_align_hold u_hold (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .mode            (mode),
        .quarantine_clear(quarantine_clear),
        .path            (job_path),
        .peak_lag        (peak_lag),
        .update          (hold_update),
        .estimate        (delay),
        .use_held        (use_held),
        .held_delay      (held_delay),
        .delays          (held_delays),
        .held            (held)
    );

    // ------------------------------------------------------------------------
    // Filter, gain sums and error
    // ------------------------------------------------------------------------

    hld_eng_align_filter u_filter (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (unit_clear),
        .frac       (frac),
        .shift      (pass_shift),
        .tap_valid  (pair_valid),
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
        .gain_ref      (job_gain_ref),
        .gain_latch    (job_gain_latch),
        .done          (gain_done),
        .gain_re       (gain_re),
        .gain_im       (gain_im),
        .gain_used     (gain_used)
    );

    // ------------------------------------------------------------------------
    // Log of the energies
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

endmodule
