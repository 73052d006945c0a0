// ============================================================================
// hld_eng_align_buffer.v : alignment buffer access and delay estimate
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align_buffer #(
    parameter STEP_W         = 12,
    parameter GROUP_W        = 3,
    parameter GROUP_SHIFT    = 4,
    parameter NUM_GROUP_LAGS = 16,
    parameter ERROR_W        = 18,
    parameter QUOTIENT_W     = 5
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire unit_clear,
    input wire job_abort,

    // read and write steps
    input  wire [    STEP_W-1:0] step,
    input  wire [   GROUP_W-1:0] group,
    input  wire [`HLD_LAG_W-2:0] whole,
    input  wire                  lag_request,
    input  wire                  pass_request,
    input  wire                  error_pass,
    input  wire                  late,
    input  wire [    STEP_W-1:0] written,
    output wire                  first_clash,
    output wire                  write_valid,

    // samples to the lag search and filter
    output wire [`HLD_IQ_W-1:0] obs_sample,
    output wire [`HLD_IQ_W-1:0] tx_sample,
    output wire                 lag_shift,
    output wire                 pass_shift,
    output wire                 pair_valid,
    output wire                 tx_energy_valid,
    output wire                 obs_energy_valid,

    // errors to write back
    input wire                 error_valid,
    input wire [2*ERROR_W-1:0] error_value,

    // fractional delay
    input  wire                    flat_peak,
    input  wire                    slope_neg,
    input  wire [  QUOTIENT_W-1:0] div_quotient,
    // the top lag bit is not part of the delay
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  `HLD_LAG_W-1:0] peak_lag,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                    use_held,
    input  wire [`HLD_DELAY_W-1:0] held_delay,
    output wire [`HLD_DELAY_W-1:0] delay,
    output wire [`HLD_DELAY_W-1:0] delay_used,

    // capture buffers, lane 0 and 1 of the transmit and observed windows
    output wire [                `HLD_BUF_SLOTS-1:0] buf_en,
    output wire [                `HLD_BUF_SLOTS-1:0] buf_wr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_wdata,
    // only the sample bits of each word are read
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_rdata
    // verilator lint_on UNUSEDSIGNAL
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam NUM_SLOTS = `HLD_BUF_SLOTS;
    localparam FRAC_W = `HLD_FRAC_W;
    localparam INDEX_W = ADDR_W + 1;
    localparam LAG_W = `HLD_LAG_W;
    localparam DELAY_W = `HLD_DELAY_W;

    localparam [GROUP_W-1:0] TX_ENERGY_GROUP = 0;
    localparam integer OBS_ENERGY_INDEX = 32 / NUM_GROUP_LAGS;
    localparam [GROUP_W-1:0] OBS_ENERGY_GROUP = OBS_ENERGY_INDEX[GROUP_W-1:0];
    localparam [STEP_W-1:0] LAG_PRIME = NUM_GROUP_LAGS - 1;
    localparam [STEP_W-1:0] FILTER_PRIME = 7;
    localparam [STEP_W-1:0] FILTER_BACK = 3;
    localparam [QUOTIENT_W-1:0] FRAC_LIMIT = 5'd16;

    localparam SLOT_TX0 = 0;
    localparam SLOT_TX1 = 1;
    localparam SLOT_OBS0 = 2;
    localparam SLOT_OBS1 = 3;

    // ------------------------------------------------------------------------
    // Read requests
    // ------------------------------------------------------------------------

    // Lag group g pairs u(n) with y(n + 16g .. n + 16g + 15), so the observed
    // stream runs 15 samples ahead of the transmit stream. The filter pass
    // runs the observed stream Li - 3 + 7 samples ahead.
    wire [LAG_W-1:0] group_lag = {group, {GROUP_SHIFT{1'b0}}};
    wire [STEP_W-1:0] lag_obs_index = {{(STEP_W - LAG_W) {1'b0}}, group_lag} + step;
    wire [STEP_W-1:0] lag_tx_index = step - LAG_PRIME;
    wire [STEP_W-1:0] pass_obs_index = ({{(STEP_W - LAG_W + 1) {1'b0}}, whole} - FILTER_BACK) +
        step;
    wire [STEP_W-1:0] pass_tx_index = step - FILTER_PRIME;
    wire lag_tx_valid = (step >= LAG_PRIME);
    wire pass_tx_valid = (step >= FILTER_PRIME);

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
                tag_tx_energy_reg[TAG_DEPTH-1:0],
                lag_request & tx_valid & (group == TX_ENERGY_GROUP)
            };
            tag_obs_energy_reg <= {
                tag_obs_energy_reg[TAG_DEPTH-1:0],
                lag_request & tx_valid & (group == OBS_ENERGY_GROUP)
            };
        end
    end

    assign pair_valid       = tag_pair_reg[TAG_DEPTH];
    assign tx_energy_valid  = tag_tx_energy_reg[TAG_DEPTH];
    assign obs_energy_valid = tag_obs_energy_reg[TAG_DEPTH];

    // ------------------------------------------------------------------------
    // Read data
    // ------------------------------------------------------------------------

    reg     [IQ_W-1:0] rdata_reg[0:NUM_SLOTS-1];

    integer            slot;
    always @(posedge clk) begin
        for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
            rdata_reg[slot] <= buf_rdata[slot*DATA_W+:IQ_W];
        end
    end

    assign obs_sample = tag_obs_lane_reg[TAG_DEPTH] ? rdata_reg[SLOT_OBS1] : rdata_reg[SLOT_OBS0];
    assign tx_sample = tag_tx_lane_reg[TAG_DEPTH] ? rdata_reg[SLOT_TX1] : rdata_reg[SLOT_TX0];
    assign lag_shift = tag_valid_reg[TAG_DEPTH] & tag_lag_reg[TAG_DEPTH];
    assign pass_shift = tag_valid_reg[TAG_DEPTH] & ~tag_lag_reg[TAG_DEPTH];

    // ------------------------------------------------------------------------
    // Fractional delay
    // ------------------------------------------------------------------------

    wire [QUOTIENT_W-1:0] frac_mag = (div_quotient > FRAC_LIMIT) ? FRAC_LIMIT : div_quotient;
    wire [   DELAY_W-1:0] delay_base = {peak_lag[LAG_W-2:0], {FRAC_W{1'b0}}};
    wire [   DELAY_W-1:0] delay_step = {{(DELAY_W - QUOTIENT_W) {1'b0}}, frac_mag};
    assign delay = flat_peak ? delay_base :
        slope_neg ? delay_base - delay_step : delay_base + delay_step;

    assign delay_used = use_held ? held_delay : delay;

    // ------------------------------------------------------------------------
    // Error write-back
    // ------------------------------------------------------------------------

    // The read stream alternates lanes every clock and so do the errors.
    // When the first error meets a read of its own lane, every error is
    // held one clock so that each write finds its lane free.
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

    wire write_lane = written[0];
    wire read_lane = obs_index[0];
    assign first_clash = (written == {STEP_W{1'b0}}) && error_valid &&
        read_request && (read_lane == write_lane);
    wire write_late = late | first_clash;
    assign write_valid = write_late ? held_valid_reg : error_valid;
    wire [2*ERROR_W-1:0] write_value = write_late ? held_value_reg : error_value;

    // ------------------------------------------------------------------------
    // Buffer requests
    // ------------------------------------------------------------------------

    reg [NUM_SLOTS-1:0] buf_en_reg;
    reg [NUM_SLOTS-1:0] buf_wr_reg;
    reg [ADDR_W-1:0] buf_addr_reg[0:NUM_SLOTS-1];
    reg [DATA_W-1:0] write_data_reg;

    wire issue_read = read_request & ~job_abort & ~clear;
    wire issue_write = error_pass & write_valid & ~job_abort & ~clear;
    wire [ADDR_W-1:0] obs_word = obs_index[INDEX_W-1:1];
    wire [ADDR_W-1:0] tx_word = tx_index[INDEX_W-1:1];
    wire [ADDR_W-1:0] write_word = written[INDEX_W-1:1];

    always @(posedge clk) begin
        if (!rst_n) begin
            buf_en_reg <= {NUM_SLOTS{1'b0}};
            buf_wr_reg <= {NUM_SLOTS{1'b0}};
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

endmodule
