// ============================================================================
// hld_eng_solver.v : Cholesky solver top and LUT conversion
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control, mode 0 solves the normal equations, 1 converts vector_in
    input  wire                       start,
    input  wire                       mode,
    // The path is chosen by the scheduler and needs no action here.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`HLD_PATH_SEL_W-1:0] path,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`HLD_LUT_ADDR_W-1:0] highest_bin,
    // The port name is fixed by the engine interface.
    // verilator lint_off SYMRSVDWORD
    input  wire                       abort,
    // verilator lint_on SYMRSVDWORD
    output wire                       busy,
    output wire                       done,
    output wire [ `HLD_OUTCOME_W-1:0] result,
    output wire [`HLD_LUT_ADDR_W-1:0] result_bin,

    // configuration
    input wire [                      `HLD_NUM_BASIS_W-1:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input wire [                         `HLD_LAMBDA_W-1:0] lambda,

    // starting vector of a conversion, applied vector of a solve, basis j at
    // [48j+47:48j] as {im, re}
    input wire [`HLD_VEC_W-1:0] vector_in,

    // solved vector, one basis entry per valid
    output wire                          vector_valid,
    output wire [`HLD_BASIS_INDEX_W-1:0] vector_index,
    output wire [     2*`HLD_COEF_W-1:0] vector_data,

    // normal equation reads
    output wire                      ne_req,
    output wire [`HLD_NE_ADDR_W-1:0] ne_addr,
    input  wire                      ne_ack,
    input  wire [`HLD_NE_DATA_W-1:0] ne_data,

    // load port of the path being served
    input  wire                        write_blocked,
    output wire                        term_wr,
    output wire [ `HLD_DPD_TERM_W-1:0] term_sel,
    output wire [ `HLD_TERM_CFG_W-1:0] term_wdata,
    output wire                        lut_wr,
    output wire [ `HLD_DPD_TERM_W-1:0] lut_term,
    output wire [ `HLD_LUT_ADDR_W-1:0] lut_idx,
    output wire [`HLD_LUT_ENTRY_W-1:0] lut_wdata
);

    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam NE_W = `HLD_NE_ADDR_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam WORD_W = `HLD_RAM_WORD_W;
    localparam RAM_ADDR_W = `HLD_RAM_ADDR_W;
    localparam EXP_W = `HLD_SOLVER_EXP_W;
    localparam EB_W = `HLD_SOLVER_EB_W;
    localparam COEF_W = `HLD_COEF_W;

    // ------------------------------------------------------------------------
    // Connections
    // ------------------------------------------------------------------------

    // job and loop position
    wire                   job_clear;
    wire [NUM_BASIS_W-1:0] count;
    wire [       NE_W-1:0] na;
    wire [      BIN_W-1:0] bin_hr;
    wire [NUM_BASIS_W-1:0] row;
    wire [NUM_BASIS_W-1:0] col;
    wire [NUM_BASIS_W-1:0] last_index;
    wire [       NE_W-1:0] diag;
    wire                   loading;
    wire                   phase_factor;
    wire                   phase_forward;
    wire                   phase_backward;

    // datapath steps
    wire                   row_setup;
    wire                   scale_ready;
    wire                   scale_step;
    wire                   amount_load;
    wire                   coef_step;
    wire                   inverse_write;
    wire                   root_start;
    wire                   divide_start;
    wire                   vector_load;
    wire                   vector_send;

    // row reads
    wire                   row_issue;
    wire                   read_en;
    wire [ RAM_ADDR_W-1:0] read_addr;
    wire                   read_last;
    wire                   read_busy;
    wire [       NE_W-1:0] extra_addr;
    wire                   read_dot;
    wire                   read_extra;
    wire                   read_cache;
    wire                   read_comp;
    wire [    INDEX_W-1:0] read_slot;

    // datapath status
    wire                   mul_busy;
    wire                   product_valid;
    wire                   pivot_fault;
    wire                   num_fits;
    wire                   result_fits;
    wire                   coef_overflow;
    wire                   root_done;
    wire                   divide_done;
    wire [     WORD_W-1:0] word_re;
    wire [     WORD_W-1:0] word_im;
    wire [ `HLD_VEC_W-1:0] cache_vector;

    // working RAM port
    wire                   ram_en;
    wire                   ram_we;
    wire [ RAM_ADDR_W-1:0] ram_addr;
    wire [     WORD_W-1:0] ram_wdata;
    wire [     WORD_W-1:0] ram_rdata;

    // front end
    wire                   front_start;
    wire                   front_done;
    wire                   front_fault;
    wire [      EXP_W-1:0] front_exp;
    wire [       EB_W-1:0] front_eb;
    wire [    INDEX_W-1:0] front_vec_idx;
    wire [     COEF_W-1:0] front_vec_re;
    wire [     COEF_W-1:0] front_vec_im;
    wire                   front_ram_we;
    wire [ RAM_ADDR_W-1:0] front_ram_addr;
    wire [     WORD_W-1:0] front_ram_wdata;

    // conversion
    wire                   conv_start;
    wire                   conv_done;
    wire                   conv_fault;
    wire [    INDEX_W-1:0] conv_idx;
    wire [     COEF_W-1:0] conv_coef_re;
    wire [     COEF_W-1:0] conv_coef_im;
    wire                   conv_ram_en;
    wire                   conv_ram_we;
    wire [ RAM_ADDR_W-1:0] conv_ram_addr;
    wire [     WORD_W-1:0] conv_ram_wdata;

    // ------------------------------------------------------------------------
    // Sequencer, row reads and datapath
    // ------------------------------------------------------------------------
    hld_eng_solver_control u_control (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear          (job_clear),
        .start          (start),
        .mode           (mode),
        .num_basis      (num_basis),
        .highest_bin    (highest_bin),
        .busy           (busy),
        .done           (done),
        .result         (result),
        .bin_hr         (bin_hr),
        .count          (count),
        .na             (na),
        .row            (row),
        .col            (col),
        .last_index     (last_index),
        .diag           (diag),
        .loading        (loading),
        .phase_factor   (phase_factor),
        .phase_forward  (phase_forward),
        .phase_backward (phase_backward),
        .front_start    (front_start),
        .front_done     (front_done),
        .front_fault    (front_fault),
        .front_ram_we   (front_ram_we),
        .front_ram_addr (front_ram_addr),
        .front_ram_wdata(front_ram_wdata),
        .conv_start     (conv_start),
        .conv_done      (conv_done),
        .conv_fault     (conv_fault),
        .conv_ram_en    (conv_ram_en),
        .conv_ram_we    (conv_ram_we),
        .conv_ram_addr  (conv_ram_addr),
        .conv_ram_wdata (conv_ram_wdata),
        .row_setup      (row_setup),
        .scale_ready    (scale_ready),
        .scale_step     (scale_step),
        .amount_load    (amount_load),
        .coef_step      (coef_step),
        .inverse_write  (inverse_write),
        .root_start     (root_start),
        .divide_start   (divide_start),
        .vector_load    (vector_load),
        .vector_send    (vector_send),
        .row_issue      (row_issue),
        .read_en        (read_en),
        .read_addr      (read_addr),
        .read_last      (read_last),
        .read_busy      (read_busy),
        .extra_addr     (extra_addr),
        .mul_busy       (mul_busy),
        .product_valid  (product_valid),
        .pivot_fault    (pivot_fault),
        .num_fits       (num_fits),
        .result_fits    (result_fits),
        .coef_overflow  (coef_overflow),
        .root_done      (root_done),
        .divide_done    (divide_done),
        .word_re        (word_re),
        .word_im        (word_im),
        .vector_valid   (vector_valid),
        .vector_index   (vector_index),
        .ram_en         (ram_en),
        .ram_we         (ram_we),
        .ram_addr       (ram_addr),
        .ram_wdata      (ram_wdata)
    );

    hld_eng_solver_reader u_reader (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (job_clear),
        .setup        (row_setup),
        .issue        (row_issue),
        .phase_factor (phase_factor),
        .phase_forward(phase_forward),
        .loading      (loading),
        .row          (row),
        .col          (col),
        .last_index   (last_index),
        .diag         (diag),
        .na           (na),
        .read_en      (read_en),
        .read_addr    (read_addr),
        .read_last    (read_last),
        .read_busy    (read_busy),
        .extra_addr   (extra_addr),
        .read_dot     (read_dot),
        .read_extra   (read_extra),
        .read_cache   (read_cache),
        .read_comp    (read_comp),
        .read_slot    (read_slot)
    );

    hld_eng_solver_datapath u_datapath (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (job_clear),
        .row           (row[INDEX_W-1:0]),
        .col           (col[INDEX_W-1:0]),
        .phase_factor  (phase_factor),
        .phase_forward (phase_forward),
        .phase_backward(phase_backward),
        .row_setup     (row_setup),
        .scale_ready   (scale_ready),
        .scale_step    (scale_step),
        .amount_load   (amount_load),
        .coef_step     (coef_step),
        .inverse_write (inverse_write),
        .root_start    (root_start),
        .divide_start  (divide_start),
        .vector_load   (vector_load),
        .vector_send   (vector_send),
        .read_dot      (read_dot),
        .read_extra    (read_extra),
        .read_cache    (read_cache),
        .read_comp     (read_comp),
        .read_slot     (read_slot),
        .ram_rdata     (ram_rdata),
        .mul_busy      (mul_busy),
        .product_valid (product_valid),
        .pivot_fault   (pivot_fault),
        .num_fits      (num_fits),
        .result_fits   (result_fits),
        .coef_overflow (coef_overflow),
        .root_done     (root_done),
        .divide_done   (divide_done),
        .word_re       (word_re),
        .word_im       (word_im),
        .lambda        (lambda),
        .front_exp     (front_exp),
        .front_eb      (front_eb),
        .vector_in     (vector_in),
        .vector_data   (vector_data),
        .cache_vector  (cache_vector)
    );

    // cache reads and job clear
    hld_eng_solver_select u_select (
        .clear        (clear),
        .abort        (abort),
        .job_clear    (job_clear),
        .cache_vector (cache_vector),
        .front_vec_idx(front_vec_idx),
        .front_vec_re (front_vec_re),
        .front_vec_im (front_vec_im),
        .conv_idx     (conv_idx),
        .conv_coef_re (conv_coef_re),
        .conv_coef_im (conv_coef_im)
    );

    // ------------------------------------------------------------------------
    // Working RAM, front end, conversion
    // ------------------------------------------------------------------------
    hld_ram_sp #(
        .ADDR_W(RAM_ADDR_W),
        .DATA_W(WORD_W)
    ) u_ram (
        .clk    (clk),
        .en     (ram_en),
        .wr_en  (ram_we),
        .addr   (ram_addr),
        .wr_data(ram_wdata),
        .rd_data(ram_rdata)
    );

    hld_eng_solver_front u_front (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (job_clear),
        .start    (front_start),
        .count    (count),
        .na       (na),
        .done     (front_done),
        .fault    (front_fault),
        .lambda   (lambda),
        .vec_idx  (front_vec_idx),
        .vec_re   (front_vec_re),
        .vec_im   (front_vec_im),
        .exp_idx  (row[INDEX_W-1:0]),
        .exp_value(front_exp),
        .eb       (front_eb),
        .ne_req   (ne_req),
        .ne_addr  (ne_addr),
        .ne_ack   (ne_ack),
        .ne_data  (ne_data),
        .ram_we   (front_ram_we),
        .ram_addr (front_ram_addr),
        .ram_wdata(front_ram_wdata)
    );

    // Writes are gated by write_blocked in the same clock, because a swap can
    // be armed in any clock.
    hld_eng_solver_conv u_conv (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (job_clear),
        .start        (conv_start),
        .count        (count),
        .highest_bin  (bin_hr),
        .done         (conv_done),
        .fault        (conv_fault),
        .basis        (basis),
        .term_cfg     (term_cfg),
        .coef_idx     (conv_idx),
        .coef_re      (conv_coef_re),
        .coef_im      (conv_coef_im),
        .ram_en       (conv_ram_en),
        .ram_we       (conv_ram_we),
        .ram_addr     (conv_ram_addr),
        .ram_wdata    (conv_ram_wdata),
        .ram_rdata    (ram_rdata),
        .write_blocked(write_blocked),
        .term_wr      (term_wr),
        .term_sel     (term_sel),
        .term_wdata   (term_wdata),
        .lut_wr       (lut_wr),
        .lut_term     (lut_term),
        .lut_idx      (lut_idx),
        .lut_wdata    (lut_wdata)
    );

    assign result_bin = bin_hr;

endmodule
