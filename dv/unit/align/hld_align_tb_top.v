// ============================================================================
// hld_align_tb_top.v : alignment unit with its four capture buffers
// ============================================================================

`include "hld_defs.vh"

module hld_align_tb_top (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // alignment job
    input  wire                      start,
    input  wire                      job_abort,
    output wire                      busy,
    output wire                      done,
    output wire [`HLD_OUTCOME_W-1:0] result,
    input  wire [              15:0] corr_min,
    input  wire [              15:0] gain_ref,
    input  wire                      gain_latch,
    output wire [              15:0] gain_out,
    output wire [   `HLD_NMSE_W-1:0] nmse,

    // held loop delay
    input  wire [            `HLD_PATH_SEL_W-1:0] path,
    input  wire [ `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode,
    input  wire [             `HLD_NUM_PATHS-1:0] quarantine_clear,
    output wire [`HLD_NUM_PATHS*`HLD_DELAY_W-1:0] held_delays,
    output wire [             `HLD_NUM_PATHS-1:0] held,

    // testbench port to the buffers, used while load_mode is 1
    input  wire                         load_mode,
    input  wire [                  3:0] load_en,
    input  wire                         load_wr,
    input  wire [  `HLD_BUF_ADDR_W-1:0] load_addr,
    input  wire [4*`HLD_BUF_DATA_W-1:0] load_wdata,
    output wire [4*`HLD_BUF_DATA_W-1:0] load_rdata,

    // alignment accesses, for counting
    output wire [3:0] access_en
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;

    wire [         3:0] buf_en;
    wire [         3:0] buf_wr;
    wire [4*ADDR_W-1:0] buf_addr;
    wire [4*DATA_W-1:0] buf_wdata;
    wire [4*DATA_W-1:0] buf_rdata;

    hld_eng_align u_align (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .start           (start),
        .abort           (job_abort),
        .busy            (busy),
        .done            (done),
        .result          (result),
        .corr_min        (corr_min),
        .gain_ref        (gain_ref),
        .gain_latch      (gain_latch),
        .gain_out        (gain_out),
        .nmse            (nmse),
        .path            (path),
        .mode            (mode),
        .quarantine_clear(quarantine_clear),
        .held_delays     (held_delays),
        .held            (held),
        .buf_en          (buf_en),
        .buf_wr          (buf_wr),
        .buf_addr        (buf_addr),
        .buf_wdata       (buf_wdata),
        .buf_rdata       (buf_rdata)
    );

    genvar slot;
    generate
        for (slot = 0; slot < 4; slot = slot + 1) begin : g_slot
            wire ram_en = load_mode ? load_en[slot] : buf_en[slot];
            wire ram_wr = load_mode ? load_wr : buf_wr[slot];
            wire [ADDR_W-1:0] ram_addr = load_mode ? load_addr : buf_addr[slot*ADDR_W+:ADDR_W];
            wire [DATA_W-1:0] ram_wdata = load_mode ? load_wdata[slot*DATA_W+:DATA_W] :
                buf_wdata[slot*DATA_W+:DATA_W];

            hld_ram_sp #(
                .ADDR_W(ADDR_W),
                .DATA_W(DATA_W)
            ) u_ram (
                .clk    (clk),
                .en     (ram_en),
                .wr_en  (ram_wr),
                .addr   (ram_addr),
                .wr_data(ram_wdata),
                .rd_data(buf_rdata[slot*DATA_W+:DATA_W])
            );
        end
    endgenerate

    assign load_rdata = buf_rdata;
    assign access_en  = buf_en;

endmodule
