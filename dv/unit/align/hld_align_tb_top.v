// ============================================================================
// hld_align_tb_top.v : alignment unit with its four capture buffers
// ============================================================================

`include "hld_defs.vh"

module hld_align_tb_top #(
    parameter SEQ_STATE_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // alignment job
    input  wire                       start,
    input  wire                       job_abort,
    output wire                       busy,
    output wire                       done,
    output wire [ `HLD_OUTCOME_W-1:0] result,
    input  wire [`HLD_CORR_MIN_W-1:0] corr_min,
    input  wire [    `HLD_GAIN_W-1:0] gain_ref,
    input  wire                       gain_latch,
    output wire [    `HLD_GAIN_W-1:0] gain_out,
    output wire [    `HLD_NMSE_W-1:0] nmse,

    // held loop delay
    input  wire [            `HLD_PATH_SEL_W-1:0] path,
    input  wire [ `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode,
    input  wire [             `HLD_NUM_PATHS-1:0] quarantine_clear,
    output wire [`HLD_NUM_PATHS*`HLD_DELAY_W-1:0] held_delays,
    output wire [             `HLD_NUM_PATHS-1:0] held,

    // testbench port to the buffers, used while load_mode is 1
    input  wire                                      load_mode,
    input  wire [                `HLD_BUF_SLOTS-1:0] load_en,
    input  wire                                      load_wr,
    input  wire [               `HLD_BUF_ADDR_W-1:0] load_addr,
    input  wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] load_wdata,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] load_rdata,

    // alignment accesses, for counting, and the held delay decision
    output wire [`HLD_BUF_SLOTS-1:0] access_en,
    output wire                      decision,

    // durations of the data-dependent steps
    output wire [SEQ_STATE_W-1:0] seq_state,
    output wire                   gain_start,
    output wire                   gain_done,
    output wire                   write_late,
    output wire                   log_start,
    output wire                   log_error_done,
    output wire                   log_tx_done
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam NUM_SLOTS = `HLD_BUF_SLOTS;

    wire [       NUM_SLOTS-1:0] buf_en;
    wire [       NUM_SLOTS-1:0] buf_wr;
    wire [NUM_SLOTS*ADDR_W-1:0] buf_addr;
    wire [NUM_SLOTS*DATA_W-1:0] buf_wdata;
    wire [NUM_SLOTS*DATA_W-1:0] buf_rdata;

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
        for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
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

    assign load_rdata     = buf_rdata;
    assign access_en      = buf_en;
    assign decision       = u_align.hold_update;

    // sequencer probes
    assign seq_state      = u_align.u_seq.state_reg;
    assign gain_start     = u_align.gain_start;
    assign gain_done      = u_align.gain_done;
    assign write_late     = u_align.late;
    assign log_start      = u_align.log_start;
    assign log_error_done = u_align.log_e_done;
    assign log_tx_done    = u_align.log_u_done;

endmodule
