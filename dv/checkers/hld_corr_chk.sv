// ============================================================================
// hld_corr_chk.sv : correlation accumulator buffer and port checkers
// ============================================================================

`include "hld_defs.vh"

module hld_corr_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic busy,
    input logic done,

    input logic [                  3:0] buf_en,
    input logic [                  3:0] buf_wr,
    input logic [4*`HLD_BUF_ADDR_W-1:0] buf_addr,

    input logic ne_a_req,
    input logic ne_a_ack,
    input logic ne_b_req,
    input logic ne_b_ack,

    // internal
    input logic job_start,
    input logic z_ready
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam WORDS = 1 << ADDR_W;
    localparam WAIT_W = 7;
    localparam [WAIT_W-1:0] WAIT_LIMIT = 7'd64;

    // ------------------------------------------------------------------------
    // Observed word history of the job
    // ------------------------------------------------------------------------
    logic [ WORDS-1:0] e_read_reg   [0:1];
    logic [ WORDS-1:0] z_written_reg[0:1];
    logic [ADDR_W-1:0] obs_addr     [0:1];
    logic [       1:0] obs_read;
    logic [       1:0] obs_write;
    logic [       1:0] z_needed;

    always_comb begin
        for (int lane = 0; lane < 2; lane++) begin
            obs_addr[lane]  = buf_addr[ADDR_W*(2+lane)+:ADDR_W];
            obs_read[lane]  = buf_en[2+lane] && !buf_wr[2+lane];
            obs_write[lane] = buf_en[2+lane] && buf_wr[2+lane];
            // words holding samples 0 to 2 are never overwritten
            z_needed[lane]  = (obs_addr[lane] > 11'd1) || (lane == 1 && obs_addr[lane] == 11'd1);
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n || clear || job_start) begin
            for (int lane = 0; lane < 2; lane++) begin
                e_read_reg[lane]    <= '0;
                z_written_reg[lane] <= '0;
            end
        end else begin
            for (int lane = 0; lane < 2; lane++) begin
                if (obs_read[lane] && !z_ready) begin
                    e_read_reg[lane][obs_addr[lane]] <= 1'b1;
                end
                if (obs_write[lane]) begin
                    z_written_reg[lane][obs_addr[lane]] <= 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Buffer rules
    // ------------------------------------------------------------------------
    buffers_idle_when_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n) !busy |-> (buf_en == 4'd0))
    else $error("hld_corr_chk: buffer access while not busy");

    write_needs_enable :
    assert property (@(posedge clk) disable iff (!rst_n) (buf_wr & ~buf_en) == 4'd0)
    else $error("hld_corr_chk: buffer write without enable");

    transmit_never_written :
    assert property (@(posedge clk) disable iff (!rst_n) buf_wr[1:0] == 2'b00)
    else $error("hld_corr_chk: transmit buffer written");

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
        z_after_e_read :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            obs_write[lane] |-> e_read_reg[lane][obs_addr[lane]])
        else $error("hld_corr_chk: z written over e(n) before e(n) was read");

        z_written_once :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            obs_write[lane] |-> !z_written_reg[lane][obs_addr[lane]])
        else $error("hld_corr_chk: observed word written twice in one job");

        z_write_before_ready :
        assert property (@(posedge clk) disable iff (!rst_n || clear) obs_write[lane] |-> !z_ready)
        else $error("hld_corr_chk: observed word written after the target was complete");

        z_read_after_write :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            (obs_read[lane] && z_ready && z_needed[lane])
                |-> z_written_reg[lane][obs_addr[lane]])
        else $error("hld_corr_chk: pass read an observed word before its z(n) was written");
    end

    // ------------------------------------------------------------------------
    // Read ports
    // ------------------------------------------------------------------------
    logic [WAIT_W-1:0] wait_a_reg;
    logic [WAIT_W-1:0] wait_b_reg;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            wait_a_reg <= '0;
            wait_b_reg <= '0;
        end else begin
            wait_a_reg <= (ne_a_req && !ne_a_ack) ? wait_a_reg + 1'b1 : '0;
            wait_b_reg <= (ne_b_req && !ne_b_ack) ? wait_b_reg + 1'b1 : '0;
        end
    end

    ack_a_only_on_request :
    assert property (@(posedge clk) disable iff (!rst_n) ne_a_ack |-> ne_a_req)
    else $error("hld_corr_chk: port a ack without a request");

    ack_b_only_on_request :
    assert property (@(posedge clk) disable iff (!rst_n) ne_b_ack |-> ne_b_req)
    else $error("hld_corr_chk: port b ack without a request");

    ack_a_once :
    assert property (@(posedge clk) disable iff (!rst_n || clear) ne_a_ack |=> !ne_a_ack)
    else $error("hld_corr_chk: port a acknowledged twice");

    ack_b_once :
    assert property (@(posedge clk) disable iff (!rst_n || clear) ne_b_ack |=> !ne_b_ack)
    else $error("hld_corr_chk: port b acknowledged twice");

    ack_a_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) wait_a_reg < WAIT_LIMIT)
    else $error("hld_corr_chk: port a request waited too long");

    ack_b_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) wait_b_reg < WAIT_LIMIT)
    else $error("hld_corr_chk: port b request waited too long");

    request_a_held :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        (ne_a_req && !ne_a_ack) |=> ne_a_req)
    else $error("hld_corr_chk: port a request dropped before its ack");

    request_b_held :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        (ne_b_req && !ne_b_ack) |=> ne_b_req)
    else $error("hld_corr_chk: port b request dropped before its ack");

    done_ends_busy :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
    else $error("hld_corr_chk: done while busy");

endmodule

// The store checker shares the file with the accumulator checker
/* verilator lint_off DECLFILENAME */

// ----------------------------------------------------------------------------
// Normal equation store
// ----------------------------------------------------------------------------
module hld_corr_ne_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic store_cancel,

    input logic                       ram_en,
    input logic                       ram_wr,
    input logic [`HLD_BUF_ADDR_W-1:0] ram_addr
);

    localparam WORDS = 1 << `HLD_BUF_ADDR_W;

    logic [WORDS-1:0] written_reg;

    always_ff @(posedge clk) begin
        if (!rst_n || clear || store_cancel) begin
            written_reg <= '0;
        end else if (ram_en && ram_wr) begin
            written_reg[ram_addr] <= 1'b1;
        end
    end

    entry_written_once :
    assert property (@(posedge clk) disable iff (!rst_n || clear || store_cancel)
        (ram_en && ram_wr) |-> !written_reg[ram_addr])
    else $error("hld_corr_ne_chk: normal equation word written twice in one job");

endmodule

/* verilator lint_on DECLFILENAME */

bind hld_eng_corr hld_corr_chk u_hld_corr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .busy     (busy),
    .done     (done),
    .buf_en   (buf_en),
    .buf_wr   (buf_wr),
    .buf_addr (buf_addr),
    .ne_a_req (ne_a_req),
    .ne_a_ack (ne_a_ack),
    .ne_b_req (ne_b_req),
    .ne_b_ack (ne_b_ack),
    .job_start(job_start),
    .z_ready  (z_ready)
);

bind hld_eng_corr_ne hld_corr_ne_chk u_hld_corr_ne_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .store_cancel(store_cancel),
    .ram_en      (ram_en),
    .ram_wr      (ram_wr),
    .ram_addr    (ram_addr)
);
