// ============================================================================
// hld_tx_path_control.v : path advance, sample index and stage registers
// ============================================================================

`include "hld_defs.vh"

module hld_tx_path_control (
    input wire clk,
    input wire rst_n,
    input wire path_reset,

    // input port and slice
    input  wire                 s_axis_tx_tvalid,
    output wire                 s_axis_tx_tready,
    output wire                 in_push_valid,
    input  wire                 in_slice_ready,
    input  wire                 in_slice_valid,
    input  wire [`HLD_IQ_W-1:0] in_slice_data,

    // output slice and DAC port
    input  wire out_ready,
    output wire out_push,
    input  wire out_slice_valid,
    output wire m_axis_dac_tvalid,

    // advance
    output wire adv,
    output wire ev_underflow,

    // sample index, the actuator copy 103 behind
    output wire [`HLD_INDEX_W-1:0] sample_index,
    output wire [`HLD_INDEX_W-1:0] dpd_index,

    // input register
    input  wire                 sample_bank,
    output wire                 in_real,
    output wire [`HLD_IQ_W-1:0] in_data,
    output wire                 in_bank,

    // crest stage bank use
    input  wire [1:0] bank_in_use1,
    input  wire [1:0] bank_in_use2,
    output wire [1:0] bank_in_use,

    // output register
    input  wire                   dpd_real,
    input  wire [`HLD_BEAT_W-1:0] dpd_data,
    output wire [`HLD_BEAT_W-1:0] out_data
);

    // ------------------------------------------------------------------------
    // Declarations
    // ------------------------------------------------------------------------
    localparam IQ_W = `HLD_IQ_W;
    localparam BEAT_W = `HLD_BEAT_W;
    localparam INDEX_W = `HLD_INDEX_W;
    localparam [INDEX_W-1:0] DPD_INDEX_START = -`HLD_DPD_INDEX_OFFSET;

    wire [   IQ_W-1:0] taken_data;

    reg  [INDEX_W-1:0] index_reg;
    reg  [INDEX_W-1:0] index_next;
    reg  [INDEX_W-1:0] dpd_index_reg;
    reg  [INDEX_W-1:0] dpd_index_next;

    reg                in_reg_real;
    reg  [   IQ_W-1:0] in_reg_data;
    reg                in_reg_bank;

    reg                out_reg_real;
    reg  [ BEAT_W-1:0] out_reg_data;

    // ------------------------------------------------------------------------
    // Advance enable
    // ------------------------------------------------------------------------
    // The output slice ready is its registered not-full flag. The path reset
    // is itself a register, so adv stays one gate after registers. The run
    // register keeps the path still until the clock after rst_n is sampled
    // high, so the reset ends on one edge for every port of the block.
    reg                run_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            run_reg <= 1'b0;
        end else begin
            run_reg <= 1'b1;
        end
    end

    assign adv              = out_ready & ~path_reset & run_reg;

    // ------------------------------------------------------------------------
    // Input handshake
    // ------------------------------------------------------------------------
    assign in_push_valid    = s_axis_tx_tvalid & run_reg;

    // Low in path reset so no transfer is accepted and dropped by the clear
    assign s_axis_tx_tready = in_slice_ready & ~path_reset & run_reg;

    assign taken_data       = in_slice_valid ? in_slice_data : {IQ_W{1'b0}};
    assign ev_underflow     = adv & ~in_slice_valid;

    // ------------------------------------------------------------------------
    // Sample index
    // ------------------------------------------------------------------------
    // A second counter runs 103 behind for the actuator, to avoid a 32-bit
    // subtract in front of it.
    always @* begin
        index_next     = index_reg;
        dpd_index_next = dpd_index_reg;
        if (adv) begin
            index_next     = index_reg + 1'b1;
            dpd_index_next = dpd_index_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || path_reset) begin
            index_reg     <= {INDEX_W{1'b0}};
            dpd_index_reg <= DPD_INDEX_START;
        end else begin
            index_reg     <= index_next;
            dpd_index_reg <= dpd_index_next;
        end
    end

    assign sample_index = index_reg;
    assign dpd_index    = dpd_index_reg;

    // ------------------------------------------------------------------------
    // Input register
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n || path_reset) begin
            in_reg_real <= 1'b0;
            in_reg_data <= {IQ_W{1'b0}};
            in_reg_bank <= 1'b0;
        end else if (adv) begin
            in_reg_real <= in_slice_valid;
            in_reg_data <= taken_data;
            in_reg_bank <= sample_bank;
        end
    end

    assign in_real     = in_reg_real;
    assign in_data     = in_reg_data;
    assign in_bank     = in_reg_bank;

    // ------------------------------------------------------------------------
    // Pulse bank use
    // ------------------------------------------------------------------------
    assign bank_in_use = bank_in_use1 | bank_in_use2;

    // ------------------------------------------------------------------------
    // Output register
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n || path_reset) begin
            out_reg_real <= 1'b0;
            out_reg_data <= {BEAT_W{1'b0}};
        end else if (adv) begin
            out_reg_real <= dpd_real;
            out_reg_data <= dpd_data;
        end
    end

    assign out_data          = out_reg_data;
    assign out_push          = adv & out_reg_real;

    // Low in path reset, the cleared slice is empty from the next clock
    assign m_axis_dac_tvalid = out_slice_valid & ~path_reset;

endmodule
