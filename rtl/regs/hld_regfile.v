// ============================================================================
// hld_regfile.v : AXI4-Lite register file and interrupt
// ============================================================================

`include "hld_defs.vh"

// Per-path buses carry path p in slice p.
module hld_regfile (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [`HLD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`HLD_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`HLD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`HLD_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire                        irq,

    // global control
    output wire engine_reset,

    // path control
    output wire [                                              `HLD_NUM_PATHS-1:0] path_reset,
    output wire [                            `HLD_NUM_PATHS*`HLD_CFR_THRESH_W-1:0] cfr_thresh1,
    output wire [                            `HLD_NUM_PATHS*`HLD_CFR_THRESH_W-1:0] cfr_thresh2,
    output wire [                            `HLD_NUM_PATHS*`HLD_NUM_CARRIERS-1:0] car_enable,
    output wire [            `HLD_NUM_PATHS*`HLD_NUM_CARRIERS*`HLD_CAR_FREQ_W-1:0] car_freq,
    output wire [          `HLD_NUM_PATHS*`HLD_NUM_CARRIERS*`HLD_CAR_WEIGHT_W-1:0] car_weight,
    output wire [`HLD_NUM_PATHS*`HLD_NUM_CARRIERS*`HLD_PROTO_LEN*`HLD_PROTO_W-1:0] car_proto,
    output wire [                                              `HLD_NUM_PATHS-1:0] cfr_commit,
    output wire [                                              `HLD_NUM_PATHS-1:0] swap_req,
    output wire [                              `HLD_NUM_PATHS*`HLD_BOUNDARY_W-1:0] boundary_period,
    output wire [                              `HLD_NUM_PATHS*`HLD_BOUNDARY_W-1:0] boundary_offset,
    output wire [                                              `HLD_NUM_PATHS-1:0] boundary_restart,
    output wire [                                              `HLD_NUM_PATHS-1:0] dpd_term_wr,
    output wire [                              `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] dpd_term_sel,
    output wire [                              `HLD_NUM_PATHS*`HLD_TERM_CFG_W-1:0] dpd_term_wdata,
    input  wire [           `HLD_NUM_PATHS*`HLD_DPD_NUM_TERMS*`HLD_TERM_CFG_W-1:0] dpd_term_rdata,
    output wire [                                              `HLD_NUM_PATHS-1:0] dpd_lut_wr,
    output wire [                              `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] dpd_lut_term,
    output wire [                              `HLD_NUM_PATHS*`HLD_LUT_ADDR_W-1:0] dpd_lut_idx,
    output wire [                             `HLD_NUM_PATHS*`HLD_LUT_ENTRY_W-1:0] dpd_lut_wdata,

    // path status
    input wire [             `HLD_NUM_PATHS-1:0] commit_pending,
    input wire [             `HLD_NUM_PATHS-1:0] cfr_bank,
    input wire [             `HLD_NUM_PATHS-1:0] cfr_active,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_bank,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_valid,
    input wire [             `HLD_NUM_PATHS-1:0] swap_armed,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_write_blocked,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] sample_index,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] swap_index,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] switch_index,

    // path events
    input wire [`HLD_NUM_PATHS-1:0] ev_underflow,
    input wire [`HLD_NUM_PATHS-1:0] ev_pulse1,
    input wire [`HLD_NUM_PATHS-1:0] ev_clip1,
    input wire [`HLD_NUM_PATHS-1:0] ev_pulse2,
    input wire [`HLD_NUM_PATHS-1:0] ev_clip2,
    input wire [`HLD_NUM_PATHS-1:0] ev_swap_done,
    input wire [`HLD_NUM_PATHS-1:0] ev_cfr_switch
);

endmodule
