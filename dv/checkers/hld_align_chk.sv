// ============================================================================
// hld_align_chk.sv : alignment buffer access and handshake checker
// ============================================================================

`include "hld_defs.vh"

module hld_align_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic start,
    input logic abort,
    input logic busy,
    input logic done,

    input logic [                  3:0] buf_en,
    input logic [                  3:0] buf_wr,
    // only the observed slots are decoded
    // verilator lint_off UNUSEDSIGNAL
    input logic [4*`HLD_BUF_ADDR_W-1:0] buf_addr
    // verilator lint_on UNUSEDSIGNAL
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam INDEX_W = ADDR_W + 1;
    localparam [INDEX_W-1:0] ALIGN_LEN = `HLD_ALIGN_LEN;

    // ------------------------------------------------------------------------
    // Job shadow
    // ------------------------------------------------------------------------

    // A job runs from an accepted start to its done, abort or clear
    logic job_reg;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            job_reg <= 1'b0;
        end else if (start && !busy) begin
            job_reg <= 1'b1;
        end else if (done || (abort && busy)) begin
            job_reg <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Observed samples read and written in the current job
    // ------------------------------------------------------------------------

    logic [ ADDR_W-1:0] obs0_addr;
    logic [ ADDR_W-1:0] obs1_addr;
    logic [INDEX_W-1:0] obs0_index;
    logic [INDEX_W-1:0] obs1_index;
    logic               obs0_read;
    logic               obs1_read;
    logic               obs0_write;
    logic               obs1_write;

    assign obs0_addr  = buf_addr[2*ADDR_W+:ADDR_W];
    assign obs1_addr  = buf_addr[3*ADDR_W+:ADDR_W];
    assign obs0_index = {obs0_addr, 1'b0};
    assign obs1_index = {obs1_addr, 1'b1};
    assign obs0_read  = buf_en[2] && !buf_wr[2];
    assign obs1_read  = buf_en[3] && !buf_wr[3];
    assign obs0_write = buf_en[2] && buf_wr[2];
    assign obs1_write = buf_en[3] && buf_wr[3];

    // highest observed sample written since the start
    logic               written_reg;
    logic [INDEX_W-1:0] written_max_reg;
    logic [INDEX_W-1:0] write_max;

    always_comb begin
        write_max = written_max_reg;
        if (obs0_write && (!written_reg || obs0_index > write_max)) begin
            write_max = obs0_index;
        end
        if (obs1_write && (!written_reg || obs1_index > write_max)) begin
            write_max = obs1_index;
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n || clear || (start && !busy)) begin
            written_reg     <= 1'b0;
            written_max_reg <= '0;
        end else if (obs0_write || obs1_write) begin
            written_reg     <= 1'b1;
            written_max_reg <= write_max;
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------

    access_only_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) (buf_en != 4'b0000) |-> busy)
    else $error("hld_align_chk: buffer access while not busy");

    done_only_after_start :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> job_reg)
    else $error("hld_align_chk: done without a started job");

    done_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
    else $error("hld_align_chk: done while busy");

    transmit_never_written :
    assert property (@(posedge clk) disable iff (!rst_n) (buf_wr[1:0] == 2'b00))
    else $error("hld_align_chk: write to a transmit buffer");

    write_needs_enable :
    assert property (@(posedge clk) disable iff (!rst_n) ((buf_wr & ~buf_en) == 4'b0000))
    else $error("hld_align_chk: write strobe without enable");

    write_inside_error_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!obs0_write || obs0_index < ALIGN_LEN) && (!obs1_write || obs1_index < ALIGN_LEN))
    else $error("hld_align_chk: write above the error range");

    read_after_write_never :
    assert property (@(posedge clk) disable iff (!rst_n)
        written_reg |-> (!obs0_read || obs0_index > written_max_reg) &&
                        (!obs1_read || obs1_index > written_max_reg))
    else $error("hld_align_chk: observed word read after it was written");

endmodule

bind hld_eng_align hld_align_chk u_hld_align_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .start   (start),
    .abort   (abort),
    .busy    (busy),
    .done    (done),
    .buf_en  (buf_en),
    .buf_wr  (buf_wr),
    .buf_addr(buf_addr)
);
