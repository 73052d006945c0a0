// ============================================================================
// hld_eng_solver_control.v : Cholesky solver factor and substitution sequencer
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_control (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job
    input  wire                        start,
    input  wire                        mode,
    input  wire [`HLD_NUM_BASIS_W-1:0] num_basis,
    input  wire [ `HLD_LUT_ADDR_W-1:0] highest_bin,
    output wire                        busy,
    output wire                        done,
    output wire [  `HLD_OUTCOME_W-1:0] result,
    output wire [ `HLD_LUT_ADDR_W-1:0] bin_hr,
    output wire [`HLD_NUM_BASIS_W-1:0] count,
    output wire [  `HLD_NE_ADDR_W-1:0] na,

    // loop position
    output wire [`HLD_NUM_BASIS_W-1:0] row,
    output wire [`HLD_NUM_BASIS_W-1:0] col,
    output wire [`HLD_NUM_BASIS_W-1:0] last_index,
    output wire [  `HLD_NE_ADDR_W-1:0] diag,
    output wire                        loading,
    output wire                        phase_factor,
    output wire                        phase_forward,
    output wire                        phase_backward,

    // front end
    output reg                        front_start,
    input  wire                       front_done,
    input  wire                       front_fault,
    input  wire                       front_ram_we,
    input  wire [`HLD_RAM_ADDR_W-1:0] front_ram_addr,
    input  wire [`HLD_RAM_WORD_W-1:0] front_ram_wdata,

    // conversion
    output reg                        conv_start,
    input  wire                       conv_done,
    input  wire                       conv_fault,
    input  wire                       conv_ram_en,
    input  wire                       conv_ram_we,
    input  wire [`HLD_RAM_ADDR_W-1:0] conv_ram_addr,
    input  wire [`HLD_RAM_WORD_W-1:0] conv_ram_wdata,

    // datapath steps
    output reg  row_setup,
    output wire scale_ready,
    output wire scale_step,
    output reg  amount_load,
    output wire coef_step,
    output reg  inverse_write,
    output wire root_start,
    output wire divide_start,
    output reg  vector_load,
    output wire vector_send,

    // row reads
    output wire                       row_issue,
    input  wire                       read_en,
    input  wire [`HLD_RAM_ADDR_W-1:0] read_addr,
    input  wire                       read_last,
    input  wire                       read_busy,
    input  wire [ `HLD_NE_ADDR_W-1:0] extra_addr,

    // datapath status
    input wire                       mul_busy,
    input wire                       product_valid,
    input wire                       pivot_fault,
    input wire                       num_fits,
    input wire                       result_fits,
    input wire                       coef_overflow,
    input wire                       root_done,
    input wire                       divide_done,
    input wire [`HLD_RAM_WORD_W-1:0] word_re,
    input wire [`HLD_RAM_WORD_W-1:0] word_im,

    // solved vector
    output wire                          vector_valid,
    output wire [`HLD_BASIS_INDEX_W-1:0] vector_index,

    // working RAM port
    output reg                       ram_en,
    output reg                       ram_we,
    output reg [`HLD_RAM_ADDR_W-1:0] ram_addr,
    output reg [`HLD_RAM_WORD_W-1:0] ram_wdata
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    localparam NE_W = `HLD_NE_ADDR_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam ADDR_PAD = NE_W - NUM_BASIS_W;
    localparam WORD_W = `HLD_RAM_WORD_W;
    localparam RAM_ADDR_W = `HLD_RAM_ADDR_W;
    localparam PHASE_W = 2;
    localparam [NUM_BASIS_W-1:0] MAX_N = `HLD_MAX_BASIS;

    // states
    localparam ST_W = 5;
    localparam [ST_W-1:0] ST_IDLE = {INDEX_W{1'b0}};
    localparam [ST_W-1:0] ST_FRONT = 5'd1;
    localparam [ST_W-1:0] ST_ROW = 5'd2;
    localparam [ST_W-1:0] ST_ISSUE = 5'd3;
    localparam [ST_W-1:0] ST_DRAIN = 5'd4;
    localparam [ST_W-1:0] ST_PIVOT = 5'd5;
    localparam [ST_W-1:0] ST_SQRT = 5'd6;
    localparam [ST_W-1:0] ST_DIVIDE = 5'd7;
    localparam [ST_W-1:0] ST_SCALE = 5'd8;
    localparam [ST_W-1:0] ST_STORE_RE = 5'd9;
    localparam [ST_W-1:0] ST_STORE_IM = 5'd10;
    localparam [ST_W-1:0] ST_CN_AMT = 5'd11;
    localparam [ST_W-1:0] ST_CN_SHIFT = 5'd12;
    localparam [ST_W-1:0] ST_VECTOR = 5'd13;
    localparam [ST_W-1:0] ST_CONV = 5'd14;
    localparam [ST_W-1:0] ST_DONE = 5'd15;
    localparam [ST_W-1:0] ST_NUM_CHECK = 5'd16;
    localparam [ST_W-1:0] ST_RESULT_CHECK = 5'd17;
    localparam [ST_W-1:0] ST_CN_WAIT = 5'd18;

    // phases of the factor and substitution
    localparam [PHASE_W-1:0] PH_CHOL = 2'd0;
    localparam [PHASE_W-1:0] PH_FWD = 2'd1;
    localparam [PHASE_W-1:0] PH_BWD = 2'd2;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg [ST_W-1:0] state_reg;
    reg [ST_W-1:0] state_next;
    reg [NUM_BASIS_W-1:0] count_reg;
    reg [NUM_BASIS_W-1:0] count_next;
    reg [BIN_W-1:0] bin_hr_reg;
    reg [BIN_W-1:0] bin_hr_next;
    reg [NE_W-1:0] na_reg;
    reg [NE_W-1:0] na_next;
    reg [`HLD_OUTCOME_W-1:0] result_reg;
    reg [`HLD_OUTCOME_W-1:0] result_next;
    reg done_reg;
    reg done_next;

    // loop indices
    reg [NUM_BASIS_W-1:0] row_reg;
    reg [NUM_BASIS_W-1:0] row_next;
    reg [NUM_BASIS_W-1:0] col_reg;
    reg [NUM_BASIS_W-1:0] col_next;
    reg [NE_W-1:0] diag_reg;
    reg [NE_W-1:0] diag_next;
    reg [PHASE_W-1:0] phase_reg;
    reg [PHASE_W-1:0] phase_next;
    reg loading_reg;
    reg loading_next;

    // square root and divider starts
    reg root_start_reg;
    reg root_start_next;
    reg div_start_reg;
    reg div_start_next;

    // vector output
    reg vector_valid_reg;
    reg vector_valid_next;
    reg [INDEX_W-1:0] vector_index_reg;
    reg [INDEX_W-1:0] vector_index_next;

    // ------------------------------------------------------------------------
    // Derived values
    // ------------------------------------------------------------------------
    wire [NUM_BASIS_W-1:0] count_limit = (num_basis > MAX_N) ? MAX_N : num_basis;
    // The product is even, so its low bit is dropped.
    // verilator lint_off UNUSEDSIGNAL
    wire [2*NUM_BASIS_W-1:0] na_product = {{NUM_BASIS_W{1'b0}}, count_limit} *
        ({{NUM_BASIS_W{1'b0}}, count_limit} + 1'b1);
    // verilator lint_on UNUSEDSIGNAL
    wire pipe_busy = read_busy | mul_busy;

    // The datapath adds its own range checks to these steps, so that the
    // checks and the writes they gate are mapped together.
    assign scale_ready = (state_reg == ST_NUM_CHECK);

    // Fill bin, a quarter above the highest bin reached
    wire [  BIN_W:0] fill_sum = {1'b0, highest_bin} + {1'b0, highest_bin >> 2};
    wire [BIN_W-1:0] fill_bin = fill_sum[BIN_W] ? {BIN_W{1'b1}} : fill_sum[BIN_W-1:0];

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------
    always @* begin
        state_next        = state_reg;
        count_next        = count_reg;
        bin_hr_next       = bin_hr_reg;
        na_next           = na_reg;
        result_next       = result_reg;
        done_next         = 1'b0;
        row_next          = row_reg;
        col_next          = col_reg;
        diag_next         = diag_reg;
        phase_next        = phase_reg;
        loading_next      = loading_reg;
        root_start_next   = 1'b0;
        front_start       = 1'b0;
        conv_start        = 1'b0;
        div_start_next    = 1'b0;
        vector_valid_next = 1'b0;
        vector_index_next = vector_index_reg;

        row_setup         = 1'b0;
        amount_load       = 1'b0;
        inverse_write     = 1'b0;
        vector_load       = 1'b0;

        ram_en            = 1'b0;
        ram_we            = 1'b0;
        ram_addr          = {RAM_ADDR_W{1'b0}};
        ram_wdata         = {WORD_W{1'b0}};

        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    count_next  = count_limit;
                    bin_hr_next = mode ? {BIN_W{1'b1}} : fill_bin;
                    na_next     = na_product[NE_W:1];
                    result_next = `HLD_OUT_NONE;
                    row_next    = {NUM_BASIS_W{1'b0}};
                    col_next    = {NUM_BASIS_W{1'b0}};
                    diag_next   = {NE_W{1'b0}};
                    if (mode) begin
                        vector_load = 1'b1;
                        conv_start  = 1'b1;
                        state_next  = ST_CONV;
                    end else if (count_limit == {NUM_BASIS_W{1'b0}}) begin
                        conv_start = 1'b1;
                        state_next = ST_CONV;
                    end else begin
                        vector_load = 1'b1;
                        front_start = 1'b1;
                        state_next  = ST_FRONT;
                    end
                end
            end

            ST_FRONT: begin
                ram_en    = front_ram_we;
                ram_we    = front_ram_we;
                ram_addr  = front_ram_addr;
                ram_wdata = front_ram_wdata;
                if (front_done) begin
                    if (front_fault) begin
                        result_next = `HLD_OUT_SOLVER;
                        state_next  = ST_DONE;
                    end else begin
                        phase_next   = PH_CHOL;
                        col_next     = {NUM_BASIS_W{1'b0}};
                        diag_next    = {NE_W{1'b0}};
                        loading_next = 1'b1;
                        state_next   = ST_ROW;
                    end
                end
            end

            // row read by the reader
            ST_ROW: begin
                row_setup  = 1'b1;
                state_next = ST_ISSUE;
                if (phase_reg == PH_CHOL && loading_reg) begin
                    row_next = col_reg;
                end
            end

            ST_ISSUE: begin
                ram_en   = read_en;
                ram_addr = read_addr;
                if (read_last) begin
                    state_next = ST_DRAIN;
                end
            end

            // a row ends in the pivot or in the scaling by the reciprocal
            ST_DRAIN: begin
                if (!pipe_busy) begin
                    if (phase_reg == PH_CHOL && loading_reg) begin
                        loading_next = 1'b0;
                        state_next   = ST_ROW;
                    end else if (phase_reg == PH_CHOL && row_reg == col_reg) begin
                        state_next = ST_PIVOT;
                    end else begin
                        state_next = ST_NUM_CHECK;
                    end
                end
            end

            // The accumulator settles in the first clock the pipe is idle, so
            // the registered numerator check is read one clock later.
            ST_NUM_CHECK: begin
                if (!num_fits) begin
                    result_next = `HLD_OUT_SOLVER;
                    state_next  = ST_DONE;
                end else begin
                    state_next = ST_SCALE;
                end
            end

            // diagonal of L and its reciprocal
            ST_PIVOT: begin
                if (pivot_fault) begin
                    result_next = `HLD_OUT_SOLVER;
                    state_next  = ST_DONE;
                end else begin
                    root_start_next = 1'b1;
                    state_next      = ST_SQRT;
                end
            end

            ST_SQRT: begin
                if (root_done) begin
                    div_start_next = 1'b1;
                    state_next     = ST_DIVIDE;
                end
            end

            ST_DIVIDE: begin
                if (divide_done) begin
                    inverse_write = 1'b1;
                    if (col_reg == last_index) begin
                        phase_next = PH_FWD;
                        row_next   = {NUM_BASIS_W{1'b0}};
                    end else begin
                        row_next = row_reg + 1'b1;
                    end
                    state_next = ST_ROW;
                end
            end

            ST_SCALE: begin
                if (product_valid) begin
                    state_next = ST_RESULT_CHECK;
                end
            end

            // range check of the scaled product, registered in ST_SCALE
            ST_RESULT_CHECK: begin
                if (!result_fits) begin
                    result_next = `HLD_OUT_SOLVER;
                    state_next  = ST_DONE;
                end else if (phase_reg == PH_CHOL) begin
                    state_next = ST_STORE_RE;
                end else begin
                    state_next = ST_ROW;
                    if (phase_reg == PH_FWD) begin
                        if (row_reg == last_index) begin
                            phase_next = PH_BWD;
                            diag_next  = na_reg - 1'b1;
                        end else begin
                            row_next = row_reg + 1'b1;
                        end
                    end else if (row_reg == {NUM_BASIS_W{1'b0}}) begin
                        state_next = ST_CN_AMT;
                    end else begin
                        row_next  = row_reg - 1'b1;
                        diag_next = diag_reg - {{ADDR_PAD{1'b0}}, count_reg - row_reg + 1'b1};
                    end
                end
            end

            ST_STORE_RE: begin
                ram_en     = 1'b1;
                ram_we     = 1'b1;
                ram_addr   = {extra_addr, 1'b0};
                ram_wdata  = word_re;
                state_next = ST_STORE_IM;
            end

            ST_STORE_IM: begin
                ram_en     = 1'b1;
                ram_we     = 1'b1;
                ram_addr   = {extra_addr, 1'b1};
                ram_wdata  = word_im;
                state_next = ST_ROW;
                if (row_reg == last_index) begin
                    col_next     = col_reg + 1'b1;
                    diag_next    = diag_reg + {{ADDR_PAD{1'b0}}, count_reg - col_reg};
                    loading_next = 1'b1;
                end else begin
                    row_next = row_reg + 1'b1;
                end
            end

            // new vector at scale 2^16
            ST_CN_AMT: begin
                amount_load = 1'b1;
                state_next  = ST_CN_WAIT;
            end

            // overflow check registered on the new amount
            ST_CN_WAIT: begin
                state_next = ST_CN_SHIFT;
            end

            ST_CN_SHIFT: begin
                if (coef_overflow) begin
                    result_next = `HLD_OUT_SOLVER;
                    state_next  = ST_DONE;
                end else begin
                    if (row_reg == last_index) begin
                        row_next   = {NUM_BASIS_W{1'b0}};
                        state_next = ST_VECTOR;
                    end else begin
                        row_next   = row_reg + 1'b1;
                        state_next = ST_CN_AMT;
                    end
                end
            end

            ST_VECTOR: begin
                vector_valid_next = 1'b1;
                vector_index_next = row_reg[INDEX_W-1:0];
                if (row_reg == last_index) begin
                    col_next   = {NUM_BASIS_W{1'b0}};
                    conv_start = 1'b1;
                    state_next = ST_CONV;
                end else begin
                    row_next = row_reg + 1'b1;
                end
            end

            ST_CONV: begin
                ram_en    = conv_ram_en;
                ram_we    = conv_ram_we;
                ram_addr  = conv_ram_addr;
                ram_wdata = conv_ram_wdata;
                if (conv_done) begin
                    result_next = conv_fault ? `HLD_OUT_CONVERSION : `HLD_OUT_NONE;
                    state_next  = ST_DONE;
                end
            end

            ST_DONE: begin
                done_next  = 1'b1;
                state_next = ST_IDLE;
            end

            default: begin
                state_next = ST_IDLE;
            end
        endcase

        if (clear) begin
            state_next = ST_IDLE;
            done_next  = 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Control registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= ST_IDLE;
            count_reg        <= {NUM_BASIS_W{1'b0}};
            bin_hr_reg       <= {NUM_BASIS_W{1'b0}};
            na_reg           <= {NE_W{1'b0}};
            result_reg       <= `HLD_OUT_NONE;
            done_reg         <= 1'b0;
            row_reg          <= {NUM_BASIS_W{1'b0}};
            col_reg          <= {NUM_BASIS_W{1'b0}};
            diag_reg         <= {NE_W{1'b0}};
            phase_reg        <= PH_CHOL;
            loading_reg      <= 1'b0;
            root_start_reg   <= 1'b0;
            div_start_reg    <= 1'b0;
            vector_valid_reg <= 1'b0;
            vector_index_reg <= {INDEX_W{1'b0}};
        end else begin
            state_reg        <= state_next;
            count_reg        <= count_next;
            bin_hr_reg       <= bin_hr_next;
            na_reg           <= na_next;
            result_reg       <= result_next;
            done_reg         <= done_next;
            row_reg          <= row_next;
            col_reg          <= col_next;
            diag_reg         <= diag_next;
            phase_reg        <= phase_next;
            loading_reg      <= loading_next;
            root_start_reg   <= root_start_next;
            div_start_reg    <= div_start_next;
            vector_valid_reg <= vector_valid_next & ~clear;
            vector_index_reg <= vector_index_next;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign busy           = (state_reg != ST_IDLE);
    assign done           = done_reg;
    assign result         = result_reg;
    assign bin_hr         = bin_hr_reg;
    assign count          = count_reg;
    assign na             = na_reg;
    assign row            = row_reg;
    assign col            = col_reg;
    assign last_index     = count_reg - 1'b1;
    assign diag           = diag_reg;
    assign loading        = loading_reg;
    assign phase_factor   = (phase_reg == PH_CHOL);
    assign phase_forward  = (phase_reg == PH_FWD);
    assign phase_backward = (phase_reg == PH_BWD);
    assign root_start     = root_start_reg;
    assign divide_start   = div_start_reg;
    assign row_issue      = (state_reg == ST_ISSUE);
    assign scale_step     = (state_reg == ST_SCALE);
    assign coef_step      = (state_reg == ST_CN_SHIFT);
    assign vector_send    = (state_reg == ST_VECTOR);
    assign vector_valid   = vector_valid_reg;
    assign vector_index   = vector_index_reg;

endmodule
