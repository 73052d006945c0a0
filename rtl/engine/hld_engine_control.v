// ============================================================================
// hld_engine_control.v : engine buffer, load port and swap request control
// ============================================================================

`include "hld_defs.vh"

module hld_engine_control (
    input wire clk,
    input wire rst_n,
    input wire engine_reset,

    // observation receiver
    output wire                       s_axis_obs_tready,
    input  wire [`HLD_PATH_SEL_W-1:0] capture_path_sel,
    output wire [`HLD_PATH_SEL_W-1:0] obs_path_sel,

    // capture buffer requests of the three units
    input wire                                      cap_busy,
    input wire [                `HLD_BUF_SLOTS-1:0] cap_buf_en,
    input wire [                `HLD_BUF_SLOTS-1:0] cap_buf_wr,
    input wire [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] cap_buf_addr,
    input wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] cap_buf_wdata,
    input wire                                      align_busy,
    input wire [                `HLD_BUF_SLOTS-1:0] align_buf_en,
    input wire [                `HLD_BUF_SLOTS-1:0] align_buf_wr,
    input wire [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] align_buf_addr,
    input wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] align_buf_wdata,
    input wire                                      acc_busy,
    input wire [                `HLD_BUF_SLOTS-1:0] acc_buf_en,
    input wire [                `HLD_BUF_SLOTS-1:0] acc_buf_wr,
    input wire [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] acc_buf_addr,
    input wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] acc_buf_wdata,

    // capture buffer ports
    output reg [                `HLD_BUF_SLOTS-1:0] ram_en,
    output reg [                `HLD_BUF_SLOTS-1:0] ram_wr,
    output reg [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] ram_addr,
    output reg [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] ram_wdata,

    // engine load strobes
    input  wire [`HLD_PATH_SEL_W-1:0] sol_path,
    input  wire [ `HLD_NUM_PATHS-1:0] dpd_write_blocked,
    output wire                       sol_write_blocked,
    input  wire                       sol_term_wr,
    input  wire                       sol_lut_wr,
    output wire [ `HLD_NUM_PATHS-1:0] eng_term_wr,
    output wire [ `HLD_NUM_PATHS-1:0] eng_lut_wr,

    // swap requests
    input  wire [`HLD_NUM_PATHS-1:0] sw_swap_req,
    input  wire [`HLD_NUM_PATHS-1:0] holding,
    input  wire [`HLD_NUM_PATHS-1:0] arm_req,
    output wire [`HLD_NUM_PATHS-1:0] swap_held,
    output wire [`HLD_NUM_PATHS-1:0] path_swap_req
);

    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam NUM_SLOTS = `HLD_BUF_SLOTS;
    localparam PATH_SEL_W = `HLD_PATH_SEL_W;

    // ------------------------------------------------------------------------
    // Observation ready
    // ------------------------------------------------------------------------
    // engine_reset is a register of the register file, so the ready stays one
    // gate after registers.
    reg obs_run_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            obs_run_reg <= 1'b0;
        end else begin
            obs_run_reg <= 1'b1;
        end
    end

    assign s_axis_obs_tready = obs_run_reg & ~engine_reset;

    // The select shows 0 from the first clock of an engine reset, one clock
    // before the capture registers are cleared.
    assign obs_path_sel = capture_path_sel & {PATH_SEL_W{~engine_reset}};

    // ------------------------------------------------------------------------
    // Capture buffer ports
    // ------------------------------------------------------------------------
    // Only the busy unit reaches the buffers
    always @* begin
        ram_en    = {NUM_SLOTS{1'b0}};
        ram_wr    = {NUM_SLOTS{1'b0}};
        ram_addr  = cap_buf_addr;
        ram_wdata = cap_buf_wdata;
        if (cap_busy) begin
            ram_en = cap_buf_en;
            ram_wr = cap_buf_wr;
        end else if (align_busy) begin
            ram_en    = align_buf_en;
            ram_wr    = align_buf_wr;
            ram_addr  = align_buf_addr;
            ram_wdata = align_buf_wdata;
        end else if (acc_busy) begin
            ram_en    = acc_buf_en;
            ram_wr    = acc_buf_wr;
            ram_addr  = acc_buf_addr;
            ram_wdata = acc_buf_wdata;
        end
    end

    // ------------------------------------------------------------------------
    // Engine load strobes
    // ------------------------------------------------------------------------
    // The strobes reach only the path being served. The solver is cleared one
    // clock into an engine reset, so the strobes are gated from its first
    // clock.
    wire load_open;

    assign sol_write_blocked = dpd_write_blocked[sol_path];
    assign load_open         = !engine_reset;

    genvar path;
    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_load
            wire served;

            assign served            = (sol_path == path) && load_open;
            assign eng_term_wr[path] = sol_term_wr & served;
            assign eng_lut_wr[path]  = sol_lut_wr & served;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Swap requests
    // ------------------------------------------------------------------------
    // A software request meeting a capture of its path waits for the capture
    // to end. The held requests are not cleared by the engine reset, which
    // ends the capture and so releases them.
    reg  [NUM_PATHS-1:0] swap_held_reg;
    wire [NUM_PATHS-1:0] swap_held_next;
    wire [NUM_PATHS-1:0] swap_release;

    assign swap_held_next = (swap_held_reg | sw_swap_req) & holding;
    assign swap_release   = swap_held_reg & ~holding;

    always @(posedge clk) begin
        if (!rst_n) begin
            swap_held_reg <= {NUM_PATHS{1'b0}};
        end else begin
            swap_held_reg <= swap_held_next;
        end
    end

    assign swap_held     = swap_held_reg;
    assign path_swap_req = arm_req | (sw_swap_req & ~holding) | swap_release;

endmodule
