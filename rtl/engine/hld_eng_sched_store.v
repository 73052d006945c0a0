// ============================================================================
// hld_eng_sched_store.v : coefficient store and vector transfers
// ============================================================================

`include "hld_defs.vh"

// Word address {region[2:0], path[1:0], basis[4:0], part}, part 0 re and 1
// im. Regions 0 to 2 are the starting vectors and the two set slots of every
// path, and region 5 keeps the last solve while a copy fills its slot.
// Software also names region 3 (last solve) and 4 (last good), which are
// mapped onto a slot here.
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

    // slot boundary, work of ended jobs stops
    input wire slot_end,

    // applied set of a dispatched job
    input  wire                       load_start,
    input  wire [`HLD_PATH_SEL_W-1:0] load_path,
    input  wire                       load_slot,
    output wire                       acc_ready,
    output wire [     `HLD_VEC_W-1:0] acc_vec,

    // starting vector of a job in its solve slot
    input  wire                       copy_start,
    input  wire [`HLD_PATH_SEL_W-1:0] copy_path,
    input  wire                       copy_slot,
    input  wire                       copy_converted,
    output wire                       sol_ready,

    // vector of the solver
    input  wire                  sol_take,
    output wire [`HLD_VEC_W-1:0] sol_vec,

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
    localparam TASK_W = 3;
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
    localparam [REGION_W-1:0] REGION_KEEP = 3'd5;

    localparam [TASK_W-1:0] TASK_IDLE = 3'd0;
    localparam [TASK_W-1:0] TASK_LOAD = 3'd1;
    localparam [TASK_W-1:0] TASK_COPY_READ = 3'd2;
    localparam [TASK_W-1:0] TASK_COPY_WRITE = 3'd3;
    localparam [TASK_W-1:0] TASK_SAVE = 3'd4;
    localparam [TASK_W-1:0] TASK_KEEP_READ = 3'd5;
    localparam [TASK_W-1:0] TASK_KEEP_WRITE = 3'd6;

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
    reg                  last_kept_reg;
    reg  [NUM_START-1:0] written_reg;

    reg  [   ADDR_W-1:0] sw_phys;
    reg                  sw_valid;
    wire [   PATH_W-1:0] sw_path;
    wire [ REGION_W-1:0] solve_slot_region;
    wire [ REGION_W-1:0] good_slot_region;

    assign sw_path           = store_addr[WORD_W-1-:PATH_W];
    assign solve_slot_region = last_kept_reg ? REGION_KEEP : slot_region(last_slot_reg);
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
    // Requests
    // ------------------------------------------------------------------------
    // Each requester keeps its own request, and the task in progress works
    // from its own copy of path and slot, so a new request never redirects
    // words of an earlier one.
    reg              load_req_reg;
    reg              load_req_next;
    reg [PATH_W-1:0] load_path_reg;
    reg              load_slot_reg;
    reg              copy_req_reg;
    reg              copy_req_next;
    reg [PATH_W-1:0] copy_path_reg;
    reg              copy_slot_reg;
    reg              save_req_reg;
    reg              save_req_next;
    reg [PATH_W-1:0] save_path_reg;
    reg              save_slot_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            load_path_reg <= {PATH_W{1'b0}};
            load_slot_reg <= 1'b0;
            copy_path_reg <= {PATH_W{1'b0}};
            copy_slot_reg <= 1'b0;
            save_path_reg <= {PATH_W{1'b0}};
            save_slot_reg <= 1'b0;
        end else begin
            if (load_start) begin
                load_path_reg <= load_path;
                load_slot_reg <= load_slot;
            end
            if (copy_start) begin
                copy_path_reg <= copy_path;
                copy_slot_reg <= copy_slot;
            end
            if (save_start) begin
                save_path_reg <= save_path;
                save_slot_reg <= save_slot;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Task control
    // ------------------------------------------------------------------------
    reg                  sw_busy_reg;
    reg                  sw_busy_next;
    reg  [   TASK_W-1:0] task_reg;
    reg  [   TASK_W-1:0] task_next;
    reg  [   PATH_W-1:0] task_path_reg;
    reg  [   PATH_W-1:0] task_path_next;
    reg                  task_slot_reg;
    reg                  task_slot_next;
    reg  [      K_W-1:0] issue_reg;
    reg  [      K_W-1:0] issue_next;
    reg                  issue_last_reg;
    reg                  issue_last_next;
    reg                  acc_ready_reg;
    reg                  acc_ready_next;
    reg                  sol_ready_reg;
    reg                  sol_ready_next;
    reg                  last_valid_next;
    reg  [   PATH_W-1:0] last_path_next;
    reg                  last_slot_next;
    reg                  last_kept_next;
    wire                 copy_on_last;
    wire                 copy_over_last;

    // read returns, two clocks behind the access
    reg  [RET_DEPTH-1:0] ret_task_reg;
    reg  [RET_DEPTH-1:0] ret_sol_reg;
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
    reg  [    VEC_W-1:0] write_source;
    reg                  task_read;
    reg                  task_write;
    wire                 task_stops;
    wire                 task_issued;
    wire                 reads_back;
    wire                 task_port;
    wire [   WORD_W-1:0] task_word;
    reg  [ REGION_W-1:0] task_region;
    reg  [   PATH_W-1:0] task_path;

    // Software has the port whenever it asks, tasks use the other clocks
    assign sw_go          = store_req && !sw_busy_reg;
    assign task_port      = !sw_go;
    assign reads_back     = (ret_task_reg != {RET_DEPTH{1'b0}});
    assign task_word      = {task_path, issue_reg};
    assign task_stops     = slot_end && (task_reg != TASK_SAVE) && (task_reg != TASK_IDLE);
    assign task_issued    = ram_en && !ram_wr && !sw_go && !task_stops;

    assign copy_on_last   = (last_path_reg == task_path_reg) && (last_slot_reg == task_slot_reg);
    assign copy_over_last = last_valid_reg && !last_kept_reg && copy_on_last;

    // tasks on the port
    always @* begin
        task_read    = 1'b0;
        task_write   = 1'b0;
        task_region  = slot_region(task_slot_reg);
        task_path    = task_path_reg;
        write_source = sol_vec_reg;
        case (task_reg)
            TASK_LOAD:       task_read = 1'b1;
            TASK_KEEP_READ: begin
                task_read   = 1'b1;
                task_region = solve_slot_region;
                task_path   = last_path_reg;
            end
            TASK_COPY_READ: begin
                task_read   = 1'b1;
                task_region = REGION_START;
            end
            TASK_COPY_WRITE: task_write = 1'b1;
            TASK_SAVE: begin
                task_write   = 1'b1;
                write_source = solved_reg;
            end
            TASK_KEEP_WRITE: begin
                task_write   = 1'b1;
                task_region  = REGION_KEEP;
                task_path    = last_path_reg;
                write_source = acc_vec_reg;
            end
            default:         ;
        endcase
    end

    always @* begin
        ram_en    = 1'b0;
        ram_wr    = 1'b0;
        ram_addr  = sw_phys;
        ram_wdata = store_wdata[COEF_W-1:0];
        if (sw_go) begin
            ram_en = 1'b1;
            ram_wr = store_wr;
        end else if ((task_read || task_write) && !issue_last_reg) begin
            ram_en    = 1'b1;
            ram_wr    = task_write;
            ram_addr  = {task_region, task_word};
            ram_wdata = write_source[issue_reg*COEF_W+:COEF_W];
        end
    end

    always @* begin
        sw_busy_next    = sw_busy_reg;
        task_next       = task_reg;
        task_path_next  = task_path_reg;
        task_slot_next  = task_slot_reg;
        issue_next      = issue_reg;
        issue_last_next = issue_last_reg;
        load_req_next   = load_req_reg;
        copy_req_next   = copy_req_reg;
        save_req_next   = save_req_reg;
        acc_ready_next  = acc_ready_reg;
        sol_ready_next  = sol_ready_reg;
        last_valid_next = last_valid_reg;
        last_path_next  = last_path_reg;
        last_slot_next  = last_slot_reg;
        last_kept_next  = last_kept_reg;

        // software access in flight until its ack
        if (sw_go) begin
            sw_busy_next = 1'b1;
        end else if (store_ack) begin
            sw_busy_next = 1'b0;
        end

        if (task_port && !issue_last_reg && (task_read || task_write)) begin
            issue_next      = issue_reg + 1'b1;
            issue_last_next = (issue_reg == K_LAST);
        end

        case (task_reg)
            TASK_IDLE: begin
                issue_next      = {K_W{1'b0}};
                issue_last_next = 1'b0;
                if (save_req_reg && !save_start) begin
                    save_req_next  = 1'b0;
                    task_next      = TASK_SAVE;
                    task_path_next = save_path_reg;
                    task_slot_next = save_slot_reg;
                end else if (copy_req_reg && !slot_end) begin
                    copy_req_next  = 1'b0;
                    task_next      = TASK_COPY_READ;
                    task_path_next = copy_path_reg;
                    task_slot_next = copy_slot_reg;
                end else if (load_req_reg && !slot_end && !load_start) begin
                    load_req_next  = 1'b0;
                    task_next      = TASK_LOAD;
                    task_path_next = load_path_reg;
                    task_slot_next = load_slot_reg;
                end
            end
            TASK_LOAD: begin
                if (issue_last_reg && !reads_back) begin
                    task_next      = TASK_IDLE;
                    acc_ready_next = 1'b1;
                end
            end
            // The conversion waits for the last word of the set slot, so the
            // slot is whole however early the conversion ends. A copy into the
            // slot that the solve window shows first moves the window's vector
            // to region 5.
            TASK_COPY_READ: begin
                if (issue_last_reg && !reads_back) begin
                    issue_next      = {K_W{1'b0}};
                    issue_last_next = 1'b0;
                    task_next       = copy_over_last ? TASK_KEEP_READ : TASK_COPY_WRITE;
                end
            end
            TASK_KEEP_READ: begin
                if (issue_last_reg && !reads_back) begin
                    issue_next      = {K_W{1'b0}};
                    issue_last_next = 1'b0;
                    task_next       = TASK_KEEP_WRITE;
                end
            end
            TASK_KEEP_WRITE: begin
                if (issue_last_reg) begin
                    issue_next      = {K_W{1'b0}};
                    issue_last_next = 1'b0;
                    task_next       = TASK_COPY_WRITE;
                    last_kept_next  = 1'b1;
                end
            end
            TASK_COPY_WRITE: begin
                if (issue_last_reg) begin
                    task_next      = TASK_IDLE;
                    sol_ready_next = 1'b1;
                end
            end
            TASK_SAVE: begin
                if (issue_last_reg) begin
                    task_next       = TASK_IDLE;
                    last_valid_next = 1'b1;
                    last_path_next  = task_path_reg;
                    last_slot_next  = task_slot_reg;
                    last_kept_next  = 1'b0;
                end
            end
            default: task_next = TASK_IDLE;
        endcase

        // Loads and copies stop at the boundary, and only a save runs on. A
        // copy still running here belongs to a job whose conversion never
        // started, and a load to a job that never reached its accumulation.
        if (slot_end) begin
            load_req_next  = 1'b0;
            copy_req_next  = 1'b0;
            sol_ready_next = 1'b0;
        end
        if (task_stops) begin
            task_next       = TASK_IDLE;
            issue_next      = {K_W{1'b0}};
            issue_last_next = 1'b0;
        end

        if (load_start) begin
            load_req_next  = 1'b1;
            acc_ready_next = 1'b0;
        end
        if (copy_start) begin
            copy_req_next  = 1'b1;
            sol_ready_next = 1'b0;
        end
        if (save_start) begin
            save_req_next = 1'b1;
        end

        // The solve window moves to a starting vector with its conversion,
        // as it moves to a solved vector with its save.
        if (copy_converted) begin
            last_valid_next = 1'b1;
            last_path_next  = copy_path_reg;
            last_slot_next  = copy_slot_reg;
            last_kept_next  = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            task_reg       <= TASK_IDLE;
            task_path_reg  <= {PATH_W{1'b0}};
            task_slot_reg  <= 1'b0;
            issue_reg      <= {K_W{1'b0}};
            issue_last_reg <= 1'b0;
            load_req_reg   <= 1'b0;
            copy_req_reg   <= 1'b0;
            save_req_reg   <= 1'b0;
            acc_ready_reg  <= 1'b0;
            sol_ready_reg  <= 1'b0;
            ret_task_reg   <= {RET_DEPTH{1'b0}};
            ret_sol_reg    <= {RET_DEPTH{1'b0}};
        end else begin
            task_reg       <= task_next;
            task_path_reg  <= task_path_next;
            task_slot_reg  <= task_slot_next;
            issue_reg      <= issue_next;
            issue_last_reg <= issue_last_next;
            load_req_reg   <= load_req_next;
            copy_req_reg   <= copy_req_next;
            save_req_reg   <= save_req_next;
            acc_ready_reg  <= acc_ready_next;
            sol_ready_reg  <= sol_ready_next;
            ret_task_reg   <= {ret_task_reg[0] && !task_stops, task_issued};
            ret_sol_reg    <= {ret_sol_reg[0], task_reg == TASK_COPY_READ};
        end
    end

    // The store and its pointers outlive the engine reset
    always @(posedge clk) begin
        if (!rst_n) begin
            sw_busy_reg    <= 1'b0;
            last_valid_reg <= 1'b0;
            last_path_reg  <= {PATH_W{1'b0}};
            last_slot_reg  <= 1'b0;
            last_kept_reg  <= 1'b0;
            ret_sw_reg     <= {RET_DEPTH{1'b0}};
            ret_mask_reg   <= {RET_DEPTH{1'b0}};
            ret_index_reg  <= {(2 * K_W) {1'b0}};
        end else begin
            sw_busy_reg <= sw_busy_next;
            last_valid_reg <= clear ? last_valid_reg : last_valid_next;
            last_path_reg <= clear ? last_path_reg : last_path_next;
            last_slot_reg <= clear ? last_slot_reg : last_slot_next;
            last_kept_reg <= clear ? last_kept_reg : last_kept_next;
            ret_sw_reg <= {ret_sw_reg[0], sw_go && !store_wr};
            ret_mask_reg <= {
                ret_mask_reg[0],
                sw_go ? sw_valid : ((task_reg != TASK_COPY_READ) || written_reg[task_word])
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
    // The applied set of a job lands in the accumulator vector and moves to
    // the solve vector when the job reaches the solver. A starting vector is
    // read straight into the solve vector in its solve slot, then written
    // from there into the set slot, and holds through the conversion. The
    // vector kept for the solve window passes through the accumulator
    // vector, which no job needs before the copy has ended.
    wire [K_W-1:0] ret_index;
    wire           ret_task;
    wire           save_reading;
    wire           solved_clear;
    reg            clear_held_reg;

    assign ret_index = ret_index_reg[2*K_W-1-:K_W];
    assign ret_task  = ret_task_reg[1] && !clear && !task_stops;

    // The clear of the next solve waits for the last word of a save that runs
    // on past the boundary. The save ends by clock 130 of the slot, as software
    // takes at most every other port clock, and a solve writes no entry within
    // 160 clocks of its start.
    assign save_reading = save_req_reg || ((task_reg == TASK_SAVE) && !issue_last_reg);
    assign solved_clear = (capture_clear || clear_held_reg) && !save_reading;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            clear_held_reg <= 1'b0;
        end else begin
            clear_held_reg <= (capture_clear || clear_held_reg) && save_reading;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            acc_vec_reg <= {VEC_W{1'b0}};
            sol_vec_reg <= {VEC_W{1'b0}};
            solved_reg  <= {VEC_W{1'b0}};
        end else begin
            if (ret_task && !ret_sol_reg[1]) begin
                acc_vec_reg[ret_index*COEF_W+:COEF_W] <= ret_word;
            end
            if (sol_take) begin
                sol_vec_reg <= acc_vec_reg;
            end else if (ret_task && ret_sol_reg[1]) begin
                sol_vec_reg[ret_index*COEF_W+:COEF_W] <= ret_word;
            end
            if (solved_clear) begin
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
