// ============================================================================
// hld_stream_formal.sv : formal wrapper of the two-entry slice
// ============================================================================

module hld_stream_formal #(
    parameter WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             s_tvalid,
    input logic [WIDTH-1:0] s_tdata,
    input logic             m_tready
);

    logic             s_tready;
    logic             m_tvalid;
    logic [WIDTH-1:0] m_tdata;

    hld_stream_fifo2 #(
        .WIDTH(WIDTH)
    ) dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .s_tvalid(s_tvalid),
        .s_tready(s_tready),
        .s_tdata (s_tdata),
        .m_tvalid(m_tvalid),
        .m_tready(m_tready),
        .m_tdata (m_tdata)
    );

    // ------------------------------------------------------------------------
    // Reference queue
    // ------------------------------------------------------------------------
    // A four-entry ring with free-running pointers, so a slice that loses,
    // repeats or swaps an entry parts from it.
    logic             started = 1'b0;
    logic             in_reset;
    logic [      2:0] write_pointer;
    logic [      2:0] read_pointer;
    logic [      2:0] queue_count;
    logic [WIDTH-1:0] queue          [4];
    logic             push;
    logic             pop;

    assign push        = s_tvalid && s_tready;
    assign pop         = m_tvalid && m_tready;
    assign queue_count = write_pointer - read_pointer;

    always @(posedge clk) begin
        started  <= 1'b1;
        in_reset <= !rst_n || clear;
        if (!rst_n || clear) begin
            write_pointer <= 3'd0;
            read_pointer  <= 3'd0;
        end else begin
            if (push) begin
                queue[write_pointer[1:0]] <= s_tdata;
                write_pointer             <= write_pointer + 3'd1;
            end
            if (pop) begin
                read_pointer <= read_pointer + 3'd1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @* begin
        if (!started) assume (!rst_n);
    end

    always @(posedge clk) begin
        if (started && rst_n && !clear) begin
            assert (queue_count <= 3'd2);
            assert ({1'b0, dut.count_reg} == queue_count);
            assert (s_tready == (queue_count < 3'd2));
            assert (m_tvalid == (queue_count != 3'd0));
            if (m_tvalid) assert (m_tdata == queue[read_pointer[1:0]]);
            if (queue_count == 3'd2) assert (dut.tail_reg == queue[read_pointer[1:0]+2'd1]);
        end
        if (started && in_reset) begin
            assert (!m_tvalid);
            assert (s_tready);
        end
    end

    // ------------------------------------------------------------------------
    // Reachability
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (started && rst_n && !clear) begin
            cover (queue_count == 3'd2 && pop);
            cover (queue_count == 3'd1 && push && pop);
            cover (queue_count == 3'd2 && s_tvalid && !s_tready);
            cover (queue_count == 3'd0 && !m_tvalid && m_tready);
        end
        if (started && rst_n && clear) cover (queue_count == 3'd2);
    end

endmodule
