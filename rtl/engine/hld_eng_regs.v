// ============================================================================
// hld_eng_regs.v : adaptation engine registers and windows
// ============================================================================

`include "hld_defs.vh"

// A write is decided in the clock of reg_wr. A read started by reg_rd
// answers with reg_rd_valid in the same clock for a register and up to 64
// clocks later for a window.
module hld_eng_regs (
    input wire clk,
    input wire rst_n,

    // register bus from the register file
    input  wire                        reg_wr,
    input  wire [`HLD_AXIL_ADDR_W-1:0] reg_wr_addr,
    input  wire [`HLD_AXIL_DATA_W-1:0] reg_wr_data,
    output wire                        reg_wr_error,
    input  wire                        reg_rd,
    input  wire [`HLD_AXIL_ADDR_W-1:0] reg_rd_addr,
    output wire                        reg_rd_valid,
    output wire [`HLD_AXIL_DATA_W-1:0] reg_rd_data,
    output wire                        reg_rd_error,

    // configuration
    output wire [                                      19:0] slot_len,
    output wire [                                      11:0] settle,
    output wire [                                      11:0] obs_offset,
    output wire [                                       5:0] num_basis,
    output wire [                                      15:0] mu,
    output wire [                                      15:0] lambda,
    output wire [                                       7:0] fault_limit,
    output wire [                                      15:0] nmse_margin,
    output wire [                                      15:0] nmse_ceiling,
    output wire [                                      15:0] obs_power_min,
    output wire [                                       9:0] sat_limit,
    output wire [                                      15:0] corr_min,
    output wire [                                      15:0] tx_power_min,
    output wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    output wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    output wire [                      `HLD_NUM_PATHS*2-1:0] mode_req,
    output wire [                      `HLD_NUM_PATHS*8-1:0] period,
    output wire [                      `HLD_NUM_PATHS*8-1:0] deadline,
    output wire [                      `HLD_NUM_PATHS*8-1:0] phase,
    output wire [                     `HLD_NUM_PATHS*16-1:0] gain_ref,
    output wire [                        `HLD_NUM_PATHS-1:0] quarantine_clear,
    input  wire [                        `HLD_NUM_PATHS-1:0] gain_ref_wr,
    input  wire [                                      15:0] gain_ref_wdata,

    // status and events from the scheduler
    input wire [           `HLD_NUM_PATHS*2-1:0] mode,
    input wire [          `HLD_NUM_PATHS*16-1:0] job_status,
    input wire [           `HLD_NUM_PATHS*8-1:0] min_slack,
    input wire [ `HLD_NUM_PATHS*`HLD_NMSE_W-1:0] last_nmse,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] capture_index,
    input wire [                           15:0] eng_status,
    input wire [                           31:0] slot_index,
    input wire [             `HLD_NUM_PATHS-1:0] ev_fault,
    input wire [             `HLD_NUM_PATHS-1:0] ev_miss,
    input wire [             `HLD_NUM_PATHS-1:0] ev_complete,

    // coefficient store, held until ack
    output wire        store_req,
    output wire        store_wr,
    output wire [10:0] store_addr,
    output wire [31:0] store_wdata,
    input  wire        store_ack,
    input  wire [31:0] store_rdata,

    // normal equation window, held until ack
    output wire                      ne_req,
    output wire [`HLD_NE_ADDR_W-1:0] ne_addr,
    input  wire                      ne_ack,
    input  wire [`HLD_NE_DATA_W-1:0] ne_data
);

endmodule
