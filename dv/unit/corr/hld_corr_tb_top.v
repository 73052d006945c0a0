// ============================================================================
// hld_corr_tb_top.v : accumulator unit test top with capture buffers
// ============================================================================

`include "hld_defs.vh"

// While tb_mode is 1 the testbench owns the buffer ports, to load the windows
// and read them back.
module hld_corr_tb_top (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                       start,
    input  wire                       job_abort,
    output wire                       busy,
    output wire                       done,
    output wire [`HLD_LUT_ADDR_W-1:0] highest_bin,

    // configuration
    input wire [                      `HLD_NUM_BASIS_W-1:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input wire [                             `HLD_MU_W-1:0] mu,
    input wire [                            `HLD_VEC_W-1:0] applied_vec,
    input wire [                       `HLD_LUT_ADDR_W-1:0] applied_bin,

    // normal equation reads
    input  wire                      ne_a_req,
    input  wire [`HLD_NE_ADDR_W-1:0] ne_a_addr,
    output wire                      ne_a_ack,
    output wire [`HLD_NE_DATA_W-1:0] ne_a_data,
    input  wire                      ne_b_req,
    input  wire [`HLD_NE_ADDR_W-1:0] ne_b_addr,
    output wire                      ne_b_ack,
    output wire [`HLD_NE_DATA_W-1:0] ne_b_data,

    // testbench buffer access
    input  wire                                      tb_mode,
    input  wire [                `HLD_BUF_SLOTS-1:0] tb_en,
    input  wire [                `HLD_BUF_SLOTS-1:0] tb_wr,
    input  wire [               `HLD_BUF_ADDR_W-1:0] tb_addr,
    input  wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] tb_wdata,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] tb_rdata,
    output wire [                `HLD_BUF_SLOTS-1:0] dut_buf_en
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam NUM_SLOTS = `HLD_BUF_SLOTS;

    wire [       NUM_SLOTS-1:0] buf_en;
    wire [       NUM_SLOTS-1:0] buf_wr;
    wire [NUM_SLOTS*ADDR_W-1:0] buf_addr;
    wire [NUM_SLOTS*DATA_W-1:0] buf_wdata;
    wire [NUM_SLOTS*DATA_W-1:0] buf_rdata;

    hld_eng_corr u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .start      (start),
        .abort      (job_abort),
        .busy       (busy),
        .done       (done),
        .highest_bin(highest_bin),
        .num_basis  (num_basis),
        .basis      (basis),
        .term_cfg   (term_cfg),
        .mu         (mu),
        .applied_vec(applied_vec),
        .applied_bin(applied_bin),
        .ne_a_req   (ne_a_req),
        .ne_a_addr  (ne_a_addr),
        .ne_a_ack   (ne_a_ack),
        .ne_a_data  (ne_a_data),
        .ne_b_req   (ne_b_req),
        .ne_b_addr  (ne_b_addr),
        .ne_b_ack   (ne_b_ack),
        .ne_b_data  (ne_b_data),
        .buf_en     (buf_en),
        .buf_wr     (buf_wr),
        .buf_addr   (buf_addr),
        .buf_wdata  (buf_wdata),
        .buf_rdata  (buf_rdata)
    );

    // ------------------------------------------------------------------------
    // Capture buffers
    // ------------------------------------------------------------------------
    genvar s;
    generate
        for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_buf
            hld_ram_sp #(
                .ADDR_W(ADDR_W),
                .DATA_W(DATA_W)
            ) u_ram (
                .clk    (clk),
                .en     (tb_mode ? tb_en[s] : buf_en[s]),
                .wr_en  (tb_mode ? tb_wr[s] : buf_wr[s]),
                .addr   (tb_mode ? tb_addr : buf_addr[ADDR_W*s+:ADDR_W]),
                .wr_data(tb_mode ? tb_wdata[DATA_W*s+:DATA_W] : buf_wdata[DATA_W*s+:DATA_W]),
                .rd_data(buf_rdata[DATA_W*s+:DATA_W])
            );
        end
    endgenerate

    assign tb_rdata   = buf_rdata;
    assign dut_buf_en = buf_en;

endmodule
