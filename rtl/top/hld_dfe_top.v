// ============================================================================
// hld_dfe_top.v : Headland-DFE four-path transmit front end
// ============================================================================

`include "hld_defs.vh"

module hld_dfe_top (
    input wire clk,
    input wire rst_n,

    // input streams, path p at slice p
    input  wire [          `HLD_NUM_PATHS-1:0] s_axis_tx_tvalid,
    output wire [          `HLD_NUM_PATHS-1:0] s_axis_tx_tready,
    input  wire [`HLD_NUM_PATHS*`HLD_IQ_W-1:0] s_axis_tx_tdata,

    // DAC streams
    output wire [            `HLD_NUM_PATHS-1:0] m_axis_dac_tvalid,
    input  wire [            `HLD_NUM_PATHS-1:0] m_axis_dac_tready,
    output wire [`HLD_NUM_PATHS*`HLD_BEAT_W-1:0] m_axis_dac_tdata,

    // observation receiver
    input  wire                       s_axis_obs_tvalid,
    output wire                       s_axis_obs_tready,
    input  wire [    `HLD_BEAT_W-1:0] s_axis_obs_tdata,
    output wire [`HLD_PATH_SEL_W-1:0] obs_path_sel,

    // AXI4-Lite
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

    output wire irq
);

endmodule
