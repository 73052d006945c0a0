// ============================================================================
// hld_eng_sched_store.v : coefficient store and vector transfers
// ============================================================================

`include "hld_defs.vh"

// Word address {region[2:0], path[1:0], basis[4:0], part}, part 0 re and 1
// im. Regions 0 to 2 are the starting vectors and the two set slots of every
// path. Software also names region 3 (last solve) and 4 (last good), which
// are mapped onto a slot here.
module hld_eng_sched_store (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // software access, held until ack
    input  wire                         store_req,
    input  wire                         store_wr,
    input  wire [`HLD_STORE_ADDR_W-1:0] store_addr,
    input  wire [  `HLD_REG_DATA_W-1:0] store_wdata,
    output wire                         store_ack,
    output wire [  `HLD_REG_DATA_W-1:0] store_rdata,

    // set slots of every path
    input wire [`HLD_NUM_PATHS-1:0] good_slot,
    input wire [`HLD_NUM_PATHS-1:0] good_valid,

    // vector loads, a start load also copies into a slot
    input  wire                       load_start,
    input  wire                       load_start_vec,
    input  wire [`HLD_PATH_SEL_W-1:0] load_path,
    input  wire                       load_slot,
    output wire                       acc_ready,
    output wire                       sol_ready,
    output wire [     `HLD_VEC_W-1:0] acc_vec,
    output wire [     `HLD_VEC_W-1:0] sol_vec,
    input  wire                       sol_take,

    // solved vector capture and save
    input wire                          capture_clear,
    input wire                          vector_valid,
    input wire [`HLD_BASIS_INDEX_W-1:0] vector_index,
    input wire [     2*`HLD_COEF_W-1:0] vector_data,
    input wire                          save_start,
    input wire [   `HLD_PATH_SEL_W-1:0] save_path,
    input wire                          save_slot
);

    localparam PATH_W = `HLD_PATH_SEL_W;
    localparam COEF_W = `HLD_COEF_W;
    localparam VEC_W = `HLD_VEC_W;
    localparam ADDR_W = `HLD_STORE_ADDR_W;
    localparam DATA_W = `HLD_REG_DATA_W;
    localparam TASK_W = 2;
    localparam RET_DEPTH = 2;
    localparam WORD_W = 8;
    localparam REGION_W = ADDR_W - WORD_W;
    localparam NUM_WORDS = 1 << (WORD_W - PATH_W);
    localparam NUM_START = 1 << WORD_W;
    localparam K_W = WORD_W - PATH_W;
    localparam [K_W-1:0] K_LAST = NUM_WORDS - 1;

    localparam [REGION_W-1:0] REGION_START = 3'd0;
    localparam [REGION_W-1:0] REGION_SOLVE = 3'd3;
    localparam [REGION_W-1:0] REGION_GOOD = 3'd4;

    localparam [TASK_W-1:0] TASK_IDLE = 2'd0;
    localparam [TASK_W-1:0] TASK_READ = 2'd1;
    localparam [TASK_W-1:0] TASK_WRITE = 2'd2;

    function [REGION_W-1:0] slot_region;
        input slot;
        begin
            slot_region = {1'b0, slot, !slot};
        end
    endfunction

    // ------------------------------------------------------------------------
    // Software decode
    // ------------------------------------------------------------------------
    reg                  last_valid_reg;
    reg  [   PATH_W-1:0] last_path_reg;
    reg                  last_slot_reg;
    reg  [NUM_START-1:0] written_reg;

    reg  [   ADDR_W-1:0] sw_phys;
    reg                  sw_valid;
    wire [   PATH_W-1:0] sw_path;
    wire [ REGION_W-1:0] solve_slot_region;
    wire [ REGION_W-1:0] good_slot_region;

    assign sw_path           = store_addr[WORD_W-1-:PATH_W];
    assign solve_slot_region = slot_region(last_slot_reg);
    assign good_slot_region  = slot_region(good_slot[sw_path]);

    // Store words are 24 bits wide, the upper write bits are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_wdata;
    assign unused_wdata = ^store_wdata[DATA_W-1:COEF_W];
    /* verilator lint_on UNUSEDSIGNAL */

    always @* begin
        sw_phys  = store_addr;
        sw_valid = 1'b0;
        case (store_addr[ADDR_W-1:WORD_W])
            REGION_START: sw_valid = written_reg[store_addr[WORD_W-1:0]];
            REGION_SOLVE: begin
                sw_phys  = {solve_slot_region, last_path_reg, store_addr[K_W-1:0]};
                sw_valid = last_valid_reg;
            end
            REGION_GOOD: begin
                sw_phys  = {good_slot_region, store_addr[WORD_W-1:0]};
                sw_valid = good_valid[sw_path];
            end
            default:      ;
        endcase
    end

    // ------------------------------------------------------------------------
    // Task control
    // ------------------------------------------------------------------------
    reg                  sw_busy_reg;
    reg                  sw_busy_next;
    reg  [   TASK_W-1:0] task_reg;
    reg  [   TASK_W-1:0] task_next;
    reg  [      K_W-1:0] issue_reg;
    reg  [      K_W-1:0] issue_next;
    reg                  issue_last_reg;
    reg                  issue_last_next;
    reg                  load_req_reg;
    reg                  load_req_next;
    reg                  load_vec_reg;
    reg                  load_vec_next;
    reg  [   PATH_W-1:0] load_path_reg;
    reg  [   PATH_W-1:0] load_path_next;
    reg                  load_slot_reg;
    reg                  load_slot_next;
    reg                  save_req_reg;
    reg                  save_req_next;
    reg  [   PATH_W-1:0] save_path_reg;
    reg  [   PATH_W-1:0] save_path_next;
    reg                  save_slot_reg;
    reg                  save_slot_next;
    reg                  doing_save_reg;
    reg                  doing_save_next;
    reg                  acc_ready_reg;
    reg                  acc_ready_next;
    reg                  sol_ready_reg;
    reg                  sol_ready_next;
    reg                  last_valid_next;
    reg  [   PATH_W-1:0] last_path_next;
    reg                  last_slot_next;

    // read returns, two clocks behind the access
    reg  [RET_DEPTH-1:0] ret_task_reg;
    reg  [RET_DEPTH-1:0] ret_sw_reg;
    reg  [RET_DEPTH-1:0] ret_mask_reg;
    reg  [    2*K_W-1:0] ret_index_reg;

    wire                 sw_go;
    reg                  ram_en;
    reg                  ram_wr;
    reg  [   ADDR_W-1:0] ram_addr;
    reg  [   COEF_W-1:0] ram_wdata;
    wire [   COEF_W-1:0] ram_rdata;

    reg  [    VEC_W-1:0] acc_vec_reg;
    reg  [    VEC_W-1:0] sol_vec_reg;
    reg  [    VEC_W-1:0] solved_reg;
    wire [    VEC_W-1:0] write_source;
    wire                 reads_back;
    wire                 task_port;
    wire [   WORD_W-1:0] start_word;

    // Software has the port whenever it asks, tasks use the other clocks
    assign sw_go        = store_req && !sw_busy_reg;
    assign task_port    = !sw_go;
    assign write_source = doing_save_reg ? solved_reg : acc_vec_reg;
    assign reads_back   = (ret_task_reg != {RET_DEPTH{1'b0}});
    assign start_word   = {load_path_reg, issue_reg};

    wire [REGION_W-1:0] load_slot_region;
    wire [REGION_W-1:0] save_slot_region;

    assign load_slot_region = slot_region(load_slot_reg);
    assign save_slot_region = slot_region(save_slot_reg);

    always @* begin
        ram_en    = 1'b0;
        ram_wr    = 1'b0;
        ram_addr  = sw_phys;
        ram_wdata = store_wdata[COEF_W-1:0];
        if (sw_go) begin
            ram_en = 1'b1;
            ram_wr = store_wr;
        end else if ((task_reg == TASK_READ) && !issue_last_reg) begin
            ram_en   = 1'b1;
            ram_addr = {load_vec_reg ? REGION_START : load_slot_region, start_word};
        end else if ((task_reg == TASK_WRITE) && !issue_last_reg) begin
            ram_en = 1'b1;
            ram_wr = 1'b1;
            ram_addr = doing_save_reg ? {save_slot_region, save_path_reg, issue_reg} :
                {load_slot_region, start_word};
            ram_wdata = write_source[issue_reg*COEF_W+:COEF_W];
        end
    end

    always @* begin
        sw_busy_next    = sw_busy_reg;
        task_next       = task_reg;
        issue_next      = issue_reg;
        issue_last_next = issue_last_reg;
        load_req_next   = load_req_reg;
        load_vec_next   = load_vec_reg;
        load_path_next  = load_path_reg;
        load_slot_next  = load_slot_reg;
        save_req_next   = save_req_reg;
        save_path_next  = save_path_reg;
        save_slot_next  = save_slot_reg;
        doing_save_next = doing_save_reg;
        acc_ready_next  = acc_ready_reg;
        sol_ready_next  = sol_ready_reg;
        last_valid_next = last_valid_reg;
        last_path_next  = last_path_reg;
        last_slot_next  = last_slot_reg;

        // software access in flight until its ack
        if (sw_go) begin
            sw_busy_next = 1'b1;
        end else if (store_ack) begin
            sw_busy_next = 1'b0;
        end

        if (load_start) begin
            load_req_next  = 1'b1;
            load_vec_next  = load_start_vec;
            load_path_next = load_path;
            load_slot_next = load_slot;
            if (load_start_vec) begin
                sol_ready_next = 1'b0;
            end else begin
                acc_ready_next = 1'b0;
            end
        end
        if (save_start) begin
            save_req_next  = 1'b1;
            save_path_next = save_path;
            save_slot_next = save_slot;
        end

        case (task_reg)
            TASK_IDLE: begin
                issue_next      = {K_W{1'b0}};
                issue_last_next = 1'b0;
                if (save_req_reg) begin
                    save_req_next   = 1'b0;
                    doing_save_next = 1'b1;
                    task_next       = TASK_WRITE;
                end else if (load_req_reg && !load_start) begin
                    load_req_next   = 1'b0;
                    doing_save_next = 1'b0;
                    task_next       = TASK_READ;
                end
            end
            TASK_READ: begin
                if (task_port && !issue_last_reg) begin
                    issue_next      = issue_reg + 1'b1;
                    issue_last_next = (issue_reg == K_LAST);
                end
                if (issue_last_reg && !reads_back) begin
                    issue_next      = {K_W{1'b0}};
                    issue_last_next = 1'b0;
                    if (load_vec_reg) begin
                        task_next = TASK_WRITE;
                    end else begin
                        task_next      = TASK_IDLE;
                        acc_ready_next = 1'b1;
                    end
                end
            end
            TASK_WRITE: begin
                if (task_port && !issue_last_reg) begin
                    issue_next      = issue_reg + 1'b1;
                    issue_last_next = (issue_reg == K_LAST);
                end
                if (issue_last_reg) begin
                    task_next       = TASK_IDLE;
                    last_valid_next = 1'b1;
                    if (doing_save_reg) begin
                        last_path_next = save_path_reg;
                        last_slot_next = save_slot_reg;
                    end else begin
                        last_path_next = load_path_reg;
                        last_slot_next = load_slot_reg;
                        sol_ready_next = 1'b1;
                    end
                end
            end
            default: task_next = TASK_IDLE;
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            task_reg       <= TASK_IDLE;
            issue_reg      <= {K_W{1'b0}};
            issue_last_reg <= 1'b0;
            load_req_reg   <= 1'b0;
            load_vec_reg   <= 1'b0;
            load_path_reg  <= {PATH_W{1'b0}};
            load_slot_reg  <= 1'b0;
            save_req_reg   <= 1'b0;
            save_path_reg  <= {PATH_W{1'b0}};
            save_slot_reg  <= 1'b0;
            doing_save_reg <= 1'b0;
            acc_ready_reg  <= 1'b0;
            sol_ready_reg  <= 1'b0;
            ret_task_reg   <= {RET_DEPTH{1'b0}};
        end else begin
            task_reg       <= task_next;
            issue_reg      <= issue_next;
            issue_last_reg <= issue_last_next;
            load_req_reg   <= load_req_next;
            load_vec_reg   <= load_vec_next;
            load_path_reg  <= load_path_next;
            load_slot_reg  <= load_slot_next;
            save_req_reg   <= save_req_next;
            save_path_reg  <= save_path_next;
            save_slot_reg  <= save_slot_next;
            doing_save_reg <= doing_save_next;
            acc_ready_reg  <= acc_ready_next;
            sol_ready_reg  <= sol_ready_next;
            ret_task_reg   <= {ret_task_reg[0], ram_en && !ram_wr && !sw_go};
        end
    end

    // The store and its pointers outlive the engine reset
    always @(posedge clk) begin
        if (!rst_n) begin
            sw_busy_reg    <= 1'b0;
            last_valid_reg <= 1'b0;
            last_path_reg  <= {PATH_W{1'b0}};
            last_slot_reg  <= 1'b0;
            ret_sw_reg     <= {RET_DEPTH{1'b0}};
            ret_mask_reg   <= {RET_DEPTH{1'b0}};
            ret_index_reg  <= {(2 * K_W) {1'b0}};
        end else begin
            sw_busy_reg <= sw_busy_next;
            last_valid_reg <= clear ? last_valid_reg : last_valid_next;
            last_path_reg <= clear ? last_path_reg : last_path_next;
            last_slot_reg <= clear ? last_slot_reg : last_slot_next;
            ret_sw_reg <= {ret_sw_reg[0], sw_go && !store_wr};
            ret_mask_reg <= {
                ret_mask_reg[0], sw_go ? sw_valid : (!load_vec_reg || written_reg[start_word])
            };
            ret_index_reg <= {ret_index_reg[K_W-1:0], issue_reg};
        end
    end

    // ------------------------------------------------------------------------
    // Array
    // ------------------------------------------------------------------------
    hld_ram_sp #(
        .ADDR_W(ADDR_W),
        .DATA_W(COEF_W)
    ) u_ram (
        .clk    (clk),
        .en     (ram_en),
        .wr_en  (ram_wr),
        .addr   (ram_addr),
        .wr_data(ram_wdata),
        .rd_data(ram_rdata)
    );

    // ------------------------------------------------------------------------
    // Software response and written map
    // ------------------------------------------------------------------------
    reg               store_ack_reg;
    reg  [DATA_W-1:0] store_rdata_reg;
    wire [COEF_W-1:0] ret_word;

    assign ret_word = ret_mask_reg[1] ? ram_rdata : {COEF_W{1'b0}};

    always @(posedge clk) begin
        if (!rst_n) begin
            store_ack_reg   <= 1'b0;
            store_rdata_reg <= {DATA_W{1'b0}};
            written_reg     <= {NUM_START{1'b0}};
        end else begin
            store_ack_reg <= (sw_go && store_wr) || ret_sw_reg[1];
            if (ret_sw_reg[1]) begin
                store_rdata_reg <= {{(DATA_W - COEF_W) {ret_word[COEF_W-1]}}, ret_word};
            end
            if (sw_go && store_wr && (store_addr[ADDR_W-1:WORD_W] == REGION_START)) begin
                written_reg[store_addr[WORD_W-1:0]] <= 1'b1;
            end
        end
    end

    assign store_ack   = store_ack_reg;
    assign store_rdata = store_rdata_reg;

    // ------------------------------------------------------------------------
    // Vector registers
    // ------------------------------------------------------------------------
    // Every load lands in the accumulator vector, a starting vector too, since
    // a conversion job has no accumulation. The solve vector is copied from it
    // when the job reaches the solver and then holds through the solve.
    always @(posedge clk) begin
        if (!rst_n) begin
            acc_vec_reg <= {VEC_W{1'b0}};
            sol_vec_reg <= {VEC_W{1'b0}};
            solved_reg  <= {VEC_W{1'b0}};
        end else begin
            if (ret_task_reg[1] && !clear) begin
                acc_vec_reg[ret_index_reg[2*K_W-1-:K_W]*COEF_W+:COEF_W] <= ret_word;
            end
            if (sol_take) begin
                sol_vec_reg <= acc_vec_reg;
            end
            if (capture_clear) begin
                solved_reg <= {VEC_W{1'b0}};
            end else if (vector_valid) begin
                solved_reg[vector_index*2*COEF_W+:2*COEF_W] <= vector_data;
            end
        end
    end

    assign acc_ready = acc_ready_reg;
    assign sol_ready = sol_ready_reg;
    assign acc_vec   = acc_vec_reg;
    assign sol_vec   = sol_vec_reg;

endmodule
