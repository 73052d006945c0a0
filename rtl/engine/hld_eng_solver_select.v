// ============================================================================
// hld_eng_solver_select.v : solver cache vector selects and job clear
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_select (
    // job clear of the solver units
    input  wire clear,
    // named as the solver port
    // verilator lint_off SYMRSVDWORD
    input  wire abort,
    // verilator lint_on SYMRSVDWORD
    output wire job_clear,

    // cached vector, basis j at [48j+47:48j] as {im, re}
    input wire [`HLD_VEC_W-1:0] cache_vector,

    // front end read
    input  wire [`HLD_BASIS_INDEX_W-1:0] front_vec_idx,
    output wire [        `HLD_COEF_W-1:0] front_vec_re,
    output wire [        `HLD_COEF_W-1:0] front_vec_im,

    // conversion read
    input  wire [`HLD_BASIS_INDEX_W-1:0] conv_idx,
    output wire [        `HLD_COEF_W-1:0] conv_coef_re,
    output wire [        `HLD_COEF_W-1:0] conv_coef_im
);

    localparam COEF_W = `HLD_COEF_W;

    assign job_clear = clear | abort;

    // cache reads of the front end and the conversion
    assign front_vec_re = cache_vector[2*COEF_W*front_vec_idx+:COEF_W];
    assign front_vec_im = cache_vector[2*COEF_W*front_vec_idx+COEF_W+:COEF_W];
    assign conv_coef_re = cache_vector[2*COEF_W*conv_idx+:COEF_W];
    assign conv_coef_im = cache_vector[2*COEF_W*conv_idx+COEF_W+:COEF_W];

endmodule
