// ============================================================================
// hld_stream_chk.sv : stream, slice and transmit path checkers
// ============================================================================

// ----------------------------------------------------------------------------
// AXI4-Stream protocol
// ----------------------------------------------------------------------------
module hld_stream_chk #(
    parameter WIDTH = 32
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             tvalid,
    input wire             tready,
    input wire [WIDTH-1:0] tdata
);

    // A clear drops a stalled beat by design
    a_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n || clear) tvalid && !tready |=> tvalid)
    else $error("hld_stream_chk: tvalid dropped before the handshake");

    a_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n || clear) tvalid && !tready |=> $stable(
        tdata
    ))
    else $error("hld_stream_chk: tdata changed while stalled");

    a_valid_known :
    assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid))
    else $error("hld_stream_chk: tvalid unknown outside reset");

    a_ready_known :
    assert property (@(posedge clk) rst_n |-> !$isunknown(tready))
    else $error("hld_stream_chk: tready unknown outside reset");

endmodule

// The checkers of the stream units share one file with their binds
/* verilator lint_off DECLFILENAME */

// ----------------------------------------------------------------------------
// Two-entry slice
// ----------------------------------------------------------------------------
module hld_fifo_chk #(
    parameter WIDTH = 32
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             s_tvalid,
    input wire             s_tready,
    input wire [WIDTH-1:0] s_tdata,
    input wire             m_tvalid,
    input wire             m_tready,
    input wire [WIDTH-1:0] m_tdata,
    input wire [      1:0] count
);

    localparam [1:0] DEPTH = 2'd2;

    wire             push;
    wire             pop;
    reg  [      1:0] model_count;
    reg  [WIDTH-1:0] model_head;
    reg  [WIDTH-1:0] model_tail;

    assign push = s_tvalid && s_tready;
    assign pop  = m_tvalid && m_tready;

    // Occupancy and flags
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
    else $error("hld_fifo_chk: occupancy above two");

    a_ready_flag :
    assert property (@(posedge clk) disable iff (!rst_n) s_tready == (count < DEPTH))
    else $error("hld_fifo_chk: s_tready disagrees with the occupancy");

    a_valid_flag :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid == (count != 2'd0))
    else $error("hld_fifo_chk: m_tvalid disagrees with the occupancy");

    a_no_push_full :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> count < DEPTH)
    else $error("hld_fifo_chk: push while full");

    a_no_pop_empty :
    assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != 2'd0)
    else $error("hld_fifo_chk: pop while empty");

    a_clear_empties :
    assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == 2'd0)
    else $error("hld_fifo_chk: clear left entries");

    // Order model, the head must be the oldest pushed entry
    always @(posedge clk) begin
        if (!rst_n || clear) begin
            model_count <= 2'd0;
        end else begin
            case ({
                push, pop
            })
                2'b10: begin
                    if (model_count == 2'd0) model_head <= s_tdata;
                    else model_tail <= s_tdata;
                    model_count <= model_count + 2'd1;
                end
                2'b01: begin
                    model_head  <= model_tail;
                    model_count <= model_count - 2'd1;
                end
                2'b11: begin
                    if (model_count == 2'd1) begin
                        model_head <= s_tdata;
                    end else begin
                        model_head <= model_tail;
                        model_tail <= s_tdata;
                    end
                end
                default: ;
            endcase
        end
    end

    a_model_count :
    assert property (@(posedge clk) disable iff (!rst_n || clear) count == model_count)
    else $error("hld_fifo_chk: occupancy %0d, model %0d", count, model_count);

    a_model_head :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        m_tvalid && model_count != 2'd0 |-> m_tdata == model_head)
    else $error("hld_fifo_chk: head is not the oldest entry");

    // Both sides follow the stream protocol
    hld_stream_chk #(
        .WIDTH(WIDTH)
    ) u_s_chk (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (clear),
        .tvalid(s_tvalid),
        .tready(s_tready),
        .tdata (s_tdata)
    );

    hld_stream_chk #(
        .WIDTH(WIDTH)
    ) u_m_chk (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (clear),
        .tvalid(m_tvalid),
        .tready(m_tready),
        .tdata (m_tdata)
    );

endmodule

// ----------------------------------------------------------------------------
// Half-band interpolator
// ----------------------------------------------------------------------------
module hld_halfband_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire        adv,
    input wire        out_real,
    input wire [63:0] out_data
);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !adv && !clear |=> $stable(
        {out_real, out_data}
    ))
    else $error("hld_halfband_chk: output moved without an advance");

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n) clear |=> !out_real && out_data == 64'd0)
    else $error("hld_halfband_chk: clear left a beat");

    a_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !out_real |-> out_data == 64'd0)
    else $error("hld_halfband_chk: empty beat is not zero");

endmodule

// ----------------------------------------------------------------------------
// Transmit path
// ----------------------------------------------------------------------------
module hld_tx_path_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        path_reset,
    input wire        run,
    input wire        adv,
    input wire [ 1:0] out_count,
    input wire        out_push,
    input wire        out_beat_real,
    input wire        in_valid,
    input wire        in_pop,
    input wire        ev_underflow,
    input wire        s_axis_tx_tvalid,
    input wire        s_axis_tx_tready,
    input wire [31:0] s_axis_tx_tdata,
    input wire        m_axis_dac_tvalid,
    input wire        m_axis_dac_tready,
    input wire [63:0] m_axis_dac_tdata,
    input wire [31:0] sample_index,
    input wire [31:0] tap_index
);

    localparam [31:0] INDEX_OFFSET = 32'd103;

    reg        index_known;
    reg [31:0] index_expect;

    // Flow control
    a_adv :
    assert property (@(posedge clk) disable iff (!rst_n) adv == (out_count < 2'd2 && !path_reset && run))
    else $error("hld_tx_path_chk: adv is not output slice not full");

    a_take :
    assert property (@(posedge clk) disable iff (!rst_n) in_pop == (adv && in_valid))
    else $error("hld_tx_path_chk: input slice pop without an advance");

    a_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) ev_underflow == (adv && !in_valid))
    else $error("hld_tx_path_chk: underflow event mismatch");

    a_no_empty_push :
    assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_beat_real)
    else $error("hld_tx_path_chk: empty beat pushed towards the DAC");

    a_no_real_drop :
    assert property (@(posedge clk) disable iff (!rst_n) adv && out_beat_real |-> out_push)
    else $error("hld_tx_path_chk: real beat dropped");

    // Path reset
    a_reset_ready :
    assert property (@(posedge clk) disable iff (!rst_n) path_reset || !run |-> !s_axis_tx_tready)
    else $error("hld_tx_path_chk: s_axis_tx_tready high in path reset");

    a_reset_valid :
    assert property (@(posedge clk) disable iff (!rst_n) path_reset |-> !m_axis_dac_tvalid)
    else $error("hld_tx_path_chk: m_axis_dac_tvalid high in path reset");

    a_rst_quiet :
    assert property (@(posedge clk) !rst_n |=> !s_axis_tx_tready && !m_axis_dac_tvalid)
    else $error("hld_tx_path_chk: port open in rst_n");

    a_rst_exit_ready :
    assert property (@(posedge clk) $rose(rst_n) |=> path_reset || s_axis_tx_tready)
    else $error("hld_tx_path_chk: s_axis_tx_tready low after rst_n");

    a_reset_exit_ready :
    assert property (@(posedge clk) disable iff (!rst_n) run && $fell(
        path_reset
    ) |-> s_axis_tx_tready)
    else $error("hld_tx_path_chk: s_axis_tx_tready low after the path reset");

    a_reset_index :
    assert property (@(posedge clk) disable iff (!rst_n) path_reset |=> sample_index == 32'd0)
    else $error("hld_tx_path_chk: sample index not cleared");

    // Sample index, one step per advance
    always @(posedge clk) begin
        index_known  <= rst_n;
        index_expect <= path_reset ? 32'd0 : sample_index + {31'd0, adv};
    end

    a_index_step :
    assert property (@(posedge clk) disable iff (!rst_n) index_known |-> sample_index == index_expect)
    else $error("hld_tx_path_chk: sample index step is not one per advance");

    a_tap_index :
    assert property (@(posedge clk) disable iff (!rst_n) tap_index == sample_index - INDEX_OFFSET)
    else $error("hld_tx_path_chk: tap index is not the taken index minus the offset");

    // Flow and level cover points
    wire signed [15:0] lane1_i = m_axis_dac_tdata[47:32];
    wire signed [15:0] lane1_q = m_axis_dac_tdata[63:48];

    c_input_slice_full :
    cover property (@(posedge clk) disable iff (!rst_n) run && !path_reset && !s_axis_tx_tready);

    c_dac_valid_held :
    cover property (@(posedge clk) disable iff (!rst_n) m_axis_dac_tvalid && !m_axis_dac_tready);

    c_lane1_full_scale :
    cover property (@(posedge clk) disable iff (!rst_n) m_axis_dac_tvalid &&
        (lane1_i >= 16'sd32767 || lane1_i <= -16'sd32767 ||
         lane1_q >= 16'sd32767 || lane1_q <= -16'sd32767));

    // Ports
    hld_stream_chk #(
        .WIDTH(32)
    ) u_tx_chk (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (path_reset),
        .tvalid(s_axis_tx_tvalid),
        .tready(s_axis_tx_tready),
        .tdata (s_axis_tx_tdata)
    );

    hld_stream_chk #(
        .WIDTH(64)
    ) u_dac_chk (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (path_reset),
        .tvalid(m_axis_dac_tvalid),
        .tready(m_axis_dac_tready),
        .tdata (m_axis_dac_tdata)
    );

endmodule

/* verilator lint_on DECLFILENAME */

// ----------------------------------------------------------------------------
// Binds
// ----------------------------------------------------------------------------
bind hld_stream_fifo2 hld_fifo_chk #(
    .WIDTH(WIDTH)
) u_hld_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .s_tvalid(s_tvalid),
    .s_tready(s_tready),
    .s_tdata (s_tdata),
    .m_tvalid(m_tvalid),
    .m_tready(m_tready),
    .m_tdata (m_tdata),
    .count   (count_reg)
);

bind hld_halfband hld_halfband_chk u_hld_halfband_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .adv     (adv),
    .out_real(out_real),
    .out_data(out_data)
);

bind hld_tx_path hld_tx_path_chk u_hld_tx_path_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .path_reset       (path_reset),
    .run              (u_control.run_reg),
    .adv              (adv),
    .out_count        (u_out_slice.count_reg),
    .out_push         (out_push),
    .out_beat_real    (u_control.out_reg_real),
    .in_valid         (in_slice_valid),
    .in_pop           (u_in_slice.pop),
    .ev_underflow     (ev_underflow),
    .s_axis_tx_tvalid (s_axis_tx_tvalid),
    .s_axis_tx_tready (s_axis_tx_tready),
    .s_axis_tx_tdata  (s_axis_tx_tdata),
    .m_axis_dac_tvalid(m_axis_dac_tvalid),
    .m_axis_dac_tready(m_axis_dac_tready),
    .m_axis_dac_tdata (m_axis_dac_tdata),
    .sample_index     (sample_index),
    .tap_index        (tap_index)
);
