// Frame flow proof harness

`include "srg_defs.vh"

module flow_formal (
    input wire                   clk,

    input wire                   env_sym_valid,
    input wire [15:0]            env_sym_data,
    input wire                   env_sym_last,
    input wire                   env_desc_valid,
    input wire [`SRG_DESC_W-1:0] env_desc_data,
    input wire                   env_bits_ready,
    input wire                   env_stat_ready,
    input wire                   ctrl_enable,
    input wire                   ctrl_flush,
    input wire                   ctrl_abort,
    input wire [3:0]             code_valid,
    input wire [3:0]             isi_valid,
    input wire [4*`SRG_TAPS_W-1:0] isi_taps_flat,
    input wire [`SRG_ENT_W-1:0]  prof_rd_data,
    input wire                   env_eq_done,
    input wire                   env_dec_done,
    input wire                   env_dec_stop,
    input wire                   env_dec_stop_prev,
    input wire [2:0]             dec_stop_iter,
    input wire [`SRG_UNSAT_W-1:0] dec_unsat,
    input wire [`SRG_LANES-1:0]  eg_dm_rd_data
);

    localparam SLOTS     = `SRG_SLOTS;
    localparam SLOT_W    = `SRG_SLOT_ID_W;
    localparam FRAME_MAX = 40;
    localparam WAIT_MAX  = 2;
    localparam AGE_W     = 10;

    // One reset cycle at the start
    reg started = 1'b0;
    wire rst_n;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    assign rst_n = started;

    // Smallest code in every profile: N = 64, one entry
    localparam [31:0] HDR = {9'd1, 5'd16, 2'd0, 5'd1, 7'd2, 4'd1};
    wire [4*`SRG_HDR_W-1:0] code_hdr_flat;

    assign code_hdr_flat = {HDR, HDR, HDR, HDR};

    // Sources that hold a word until it is taken
    reg                      sym_tvalid;
    reg  [15:0]              sym_tdata;
    reg                      sym_tlast;
    reg  [5:0]               sym_count;
    reg                      desc_tvalid;
    reg  [`SRG_DESC_W-1:0]   desc_tdata;
    wire                     sym_tready;
    wire                     desc_tready;

    always @(posedge clk) begin
        if (!rst_n) begin
            sym_tvalid  <= 1'b0;
            sym_count   <= 6'd0;
            desc_tvalid <= 1'b0;
        end else begin
            if (sym_tvalid && sym_tready) begin
                sym_count <= sym_tlast ? 6'd0 : sym_count + 1'b1;
            end
            if (!sym_tvalid || sym_tready) begin
                sym_tvalid <= env_sym_valid;
                sym_tdata  <= env_sym_data;
                sym_tlast  <= env_sym_last || (sym_count + (sym_tvalid && sym_tready) >= FRAME_MAX - 1);
            end
            if (!desc_tvalid || desc_tready) begin
                desc_tvalid <= env_desc_valid;
                desc_tdata  <= env_desc_data;
            end
        end
    end

    // Equalizer and decoder that answer within a few cycles
    wire                     eq_start;
    wire [SLOT_W-1:0]        eq_slot;
    wire                     eq_ctx;
    wire                     eq_first_pass;
    wire                     eq_abort;
    wire                     eq_done;
    reg                      eq_run;
    reg  [1:0]               eq_age;
    wire                     dec_start;
    wire [SLOT_W-1:0]        dec_slot;
    wire                     dec_ctx;
    wire                     dec_first_pass;
    wire                     dec_final_pass;
    wire [2:0]               dec_iters;
    wire                     dec_abort;
    wire                     dec_done;
    wire                     dec_stop;
    wire                     dec_stop_prev;
    reg                      dec_run;
    reg  [1:0]               dec_age;

    assign eq_done       = eq_run & (env_eq_done | (eq_age == WAIT_MAX));
    assign dec_done      = dec_run & (env_dec_done | (dec_age == WAIT_MAX));
    assign dec_stop      = env_dec_stop;
    assign dec_stop_prev = env_dec_stop & env_dec_stop_prev & ~dec_first_pass;

    always @(posedge clk) begin
        if (!rst_n) begin
            eq_run  <= 1'b0;
            dec_run <= 1'b0;
        end else begin
            eq_age  <= eq_age + 1'b1;
            dec_age <= dec_age + 1'b1;
            if (eq_abort || eq_done) begin
                eq_run <= 1'b0;
            end else if (eq_start) begin
                eq_run <= 1'b1;
                eq_age <= 2'd0;
            end
            if (dec_abort || dec_done) begin
                dec_run <= 1'b0;
            end else if (dec_start) begin
                dec_run <= 1'b1;
                dec_age <= 2'd0;
            end
        end
    end

    // Output sinks that stall a few cycles at most
    wire                     bits_tvalid;
    wire                     stat_tvalid;
    reg  [1:0]               bits_stall;
    reg  [1:0]               stat_stall;
    wire                     bits_tready;
    wire                     stat_tready;

    assign bits_tready = env_bits_ready | (bits_stall == WAIT_MAX);
    assign stat_tready = env_stat_ready | (stat_stall == WAIT_MAX);

    always @(posedge clk) begin
        if (!rst_n) begin
            bits_stall <= 2'd0;
            stat_stall <= 2'd0;
        end else begin
            bits_stall <= (bits_tvalid && !bits_tready) ? bits_stall + 1'b1 : 2'd0;
            stat_stall <= (stat_tvalid && !stat_tready) ? stat_stall + 1'b1 : 2'd0;
        end
    end

    // Units
    wire                               prof_rd_en;
    wire [1:0]                         prof_rd_sel;
    wire [`SRG_ENT_ADDR_W-1:0]         prof_rd_addr;
    wire                               copy_busy;
    wire [1:0]                         copy_code_sel;
    wire                               idle;
    wire [SLOTS-1:0]                   slots_busy;
    wire                               ev_admit;
    wire [SLOTS*`SRG_DESC_W-1:0]       slot_desc_flat;
    wire [SLOTS*`SRG_HDR_W-1:0]        slot_hdr_flat;
    wire [SLOTS*`SRG_TAPS_W-1:0]       slot_taps_flat;
    wire                               in_admit_valid;
    wire [SLOT_W-1:0]                  in_admit_slot;
    wire                               in_fill_valid;
    wire [SLOT_W-1:0]                  in_fill_slot;
    wire                               in_rej_valid;
    wire [SLOT_W-1:0]                  in_rej_slot;
    wire [`SRG_RES_W-1:0]              in_rej_result;
    wire                               lp_done_valid;
    wire [SLOT_W-1:0]                  lp_done_slot;
    wire                               lp_done_ctx;
    wire                               lp_done_converged;
    wire [3:0]                         lp_done_outer;
    wire [2:0]                         lp_done_inner;
    wire [`SRG_UNSAT_W-1:0]            lp_done_unsat;
    wire                               eg_ctx_release_valid;
    wire                               eg_ctx_release_ctx;
    wire                               eg_release_valid;
    wire [SLOT_W-1:0]                  eg_release_slot;
    wire                               eq_sym_rd_en;
    wire [`SRG_SLOT_ADDR_W-1:0]        eq_sym_rd_addr;
    wire [`SRG_SLOT_DATA_W-1:0]        eq_sym_rd_data;
    wire [SLOT_W-1:0]                  eg_wr_slot;
    wire [SLOT_W-1:0]                  eg_rd_slot;
    wire                               eg_slot_wr_en;
    wire [`SRG_SLOT_ADDR_W-1:0]        eg_slot_wr_addr;
    wire [`SRG_SLOT_DATA_W-1:0]        eg_slot_wr_data;
    wire                               eg_slot_rd_en;
    wire [`SRG_SLOT_ADDR_W-1:0]        eg_slot_rd_addr;
    wire [`SRG_SLOT_DATA_W-1:0]        eg_slot_rd_data;
    wire                               snap_rd_en;
    wire [`SRG_ENT_ADDR_W-1:0]         snap_rd_addr;
    wire [`SRG_ENT_W-1:0]              snap_rd_data;
    wire                               eg_dm_rd_en;
    wire                               eg_dm_rd_ctx;
    wire [`SRG_DM_ADDR_W-1:0]          eg_dm_rd_addr;
    wire [31:0]                        bits_tdata;
    wire                               bits_tlast;
    wire [`SRG_STAT_W-1:0]             stat_tdata;
    wire                               ev_stat_valid;
    wire [`SRG_RES_W-1:0]              ev_stat_result;
    wire                               ev_stat_converged;
    wire [5:0]                         ev_stat_iters;

    assign eq_sym_rd_en   = 1'b0;
    assign eq_sym_rd_addr = {`SRG_SLOT_ADDR_W{1'b0}};
    assign snap_rd_en     = 1'b0;
    assign snap_rd_addr   = {`SRG_ENT_ADDR_W{1'b0}};

    srg_ingress u_ingress (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_axis_sym_tvalid (sym_tvalid),
        .s_axis_sym_tready (sym_tready),
        .s_axis_sym_tdata  (sym_tdata),
        .s_axis_sym_tlast  (sym_tlast),
        .s_axis_desc_tvalid(desc_tvalid),
        .s_axis_desc_tready(desc_tready),
        .s_axis_desc_tdata (desc_tdata),
        .ctrl_enable       (ctrl_enable),
        .ctrl_flush        (ctrl_flush),
        .ctrl_abort        (ctrl_abort),
        .code_valid        (code_valid),
        .isi_valid         (isi_valid),
        .code_hdr_flat     (code_hdr_flat),
        .isi_taps_flat     (isi_taps_flat),
        .prof_rd_en        (prof_rd_en),
        .prof_rd_sel       (prof_rd_sel),
        .prof_rd_addr      (prof_rd_addr),
        .prof_rd_data      (prof_rd_data),
        .copy_busy         (copy_busy),
        .copy_code_sel     (copy_code_sel),
        .idle              (idle),
        .slots_busy        (slots_busy),
        .ev_admit          (ev_admit),
        .slot_desc_flat    (slot_desc_flat),
        .slot_hdr_flat     (slot_hdr_flat),
        .slot_taps_flat    (slot_taps_flat),
        .in_admit_valid    (in_admit_valid),
        .in_admit_slot     (in_admit_slot),
        .in_fill_valid     (in_fill_valid),
        .in_fill_slot      (in_fill_slot),
        .in_rej_valid      (in_rej_valid),
        .in_rej_slot       (in_rej_slot),
        .in_rej_result     (in_rej_result),
        .eg_release_valid  (eg_release_valid),
        .eg_release_slot   (eg_release_slot),
        .eq_slot           (eq_slot),
        .eq_sym_rd_en      (eq_sym_rd_en),
        .eq_sym_rd_addr    (eq_sym_rd_addr),
        .eq_sym_rd_data    (eq_sym_rd_data),
        .eg_wr_slot        (eg_wr_slot),
        .eg_rd_slot        (eg_rd_slot),
        .eg_slot_wr_en     (eg_slot_wr_en),
        .eg_slot_wr_addr   (eg_slot_wr_addr),
        .eg_slot_wr_data   (eg_slot_wr_data),
        .eg_slot_rd_en     (eg_slot_rd_en),
        .eg_slot_rd_addr   (eg_slot_rd_addr),
        .eg_slot_rd_data   (eg_slot_rd_data),
        .dec_slot          (dec_slot),
        .snap_rd_en        (snap_rd_en),
        .snap_rd_addr      (snap_rd_addr),
        .snap_rd_data      (snap_rd_data)
    );

    srg_loop u_loop (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctrl_abort          (ctrl_abort),
        .slot_desc_flat      (slot_desc_flat),
        .in_fill_valid       (in_fill_valid),
        .in_fill_slot        (in_fill_slot),
        .eq_start            (eq_start),
        .eq_slot             (eq_slot),
        .eq_ctx              (eq_ctx),
        .eq_first_pass       (eq_first_pass),
        .eq_abort            (eq_abort),
        .eq_done             (eq_done),
        .eq_busy             (eq_run),
        .dec_start           (dec_start),
        .dec_slot            (dec_slot),
        .dec_ctx             (dec_ctx),
        .dec_first_pass      (dec_first_pass),
        .dec_final_pass      (dec_final_pass),
        .dec_iters           (dec_iters),
        .dec_abort           (dec_abort),
        .dec_done            (dec_done),
        .dec_busy            (dec_run),
        .dec_stop            (dec_stop),
        .dec_stop_prev       (dec_stop_prev),
        .dec_stop_iter       (dec_stop_iter),
        .dec_unsat           (dec_unsat),
        .lp_done_valid       (lp_done_valid),
        .lp_done_slot        (lp_done_slot),
        .lp_done_ctx         (lp_done_ctx),
        .lp_done_converged   (lp_done_converged),
        .lp_done_outer       (lp_done_outer),
        .lp_done_inner       (lp_done_inner),
        .lp_done_unsat       (lp_done_unsat),
        .eg_ctx_release_valid(eg_ctx_release_valid),
        .eg_ctx_release_ctx  (eg_ctx_release_ctx)
    );

    srg_egress u_egress (
        .clk                 (clk),
        .rst_n               (rst_n),
        .m_axis_bits_tvalid  (bits_tvalid),
        .m_axis_bits_tready  (bits_tready),
        .m_axis_bits_tdata   (bits_tdata),
        .m_axis_bits_tlast   (bits_tlast),
        .m_axis_stat_tvalid  (stat_tvalid),
        .m_axis_stat_tready  (stat_tready),
        .m_axis_stat_tdata   (stat_tdata),
        .ctrl_abort          (ctrl_abort),
        .slot_desc_flat      (slot_desc_flat),
        .slot_hdr_flat       (slot_hdr_flat),
        .in_admit_valid      (in_admit_valid),
        .in_admit_slot       (in_admit_slot),
        .in_rej_valid        (in_rej_valid),
        .in_rej_slot         (in_rej_slot),
        .in_rej_result       (in_rej_result),
        .lp_done_valid       (lp_done_valid),
        .lp_done_slot        (lp_done_slot),
        .lp_done_ctx         (lp_done_ctx),
        .lp_done_converged   (lp_done_converged),
        .lp_done_outer       (lp_done_outer),
        .lp_done_inner       (lp_done_inner),
        .lp_done_unsat       (lp_done_unsat),
        .eg_ctx_release_valid(eg_ctx_release_valid),
        .eg_ctx_release_ctx  (eg_ctx_release_ctx),
        .eg_release_valid    (eg_release_valid),
        .eg_release_slot     (eg_release_slot),
        .eg_wr_slot          (eg_wr_slot),
        .eg_rd_slot          (eg_rd_slot),
        .eg_slot_wr_en       (eg_slot_wr_en),
        .eg_slot_wr_addr     (eg_slot_wr_addr),
        .eg_slot_wr_data     (eg_slot_wr_data),
        .eg_slot_rd_en       (eg_slot_rd_en),
        .eg_slot_rd_addr     (eg_slot_rd_addr),
        .eg_slot_rd_data     (eg_slot_rd_data),
        .eg_dm_rd_en         (eg_dm_rd_en),
        .eg_dm_rd_ctx        (eg_dm_rd_ctx),
        .eg_dm_rd_addr       (eg_dm_rd_addr),
        .eg_dm_rd_data       (eg_dm_rd_data),
        .ev_stat_valid       (ev_stat_valid),
        .ev_stat_result      (ev_stat_result),
        .ev_stat_converged   (ev_stat_converged),
        .ev_stat_iters       (ev_stat_iters)
    );

    // Tags of the admitted frames, oldest first
    reg  [15:0]              tag_fifo[0:3];
    reg  [1:0]               tag_rd;
    reg  [1:0]               tag_wr;
    reg  [2:0]               tag_count;
    reg  [AGE_W-1:0]         head_age;
    wire                     desc_fire;
    wire                     stat_fire;

    assign desc_fire = desc_tvalid & desc_tready;
    assign stat_fire = stat_tvalid & stat_tready;

    always @(posedge clk) begin
        if (!rst_n) begin
            tag_rd    <= 2'd0;
            tag_wr    <= 2'd0;
            tag_count <= 3'd0;
            head_age  <= {AGE_W{1'b0}};
        end else begin
            if (desc_fire) begin
                tag_fifo[tag_wr] <= desc_tdata[`SRG_DESC_TAG];
                tag_wr           <= tag_wr + 1'b1;
            end
            if (stat_fire) begin
                tag_rd <= tag_rd + 1'b1;
            end
            tag_count <= tag_count + desc_fire - stat_fire;
            if (stat_fire || tag_count == 0) begin
                head_age <= {AGE_W{1'b0}};
            end else if (~&head_age) begin
                head_age <= head_age + 1'b1;
            end
        end
    end

    // Slot and context owners
    localparam [1:0] OWN_NONE    = 2'd0;
    localparam [1:0] OWN_INGRESS = 2'd1;
    localparam [1:0] OWN_LOOP    = 2'd2;
    localparam [1:0] OWN_EGRESS  = 2'd3;

    reg  [1:0]               slot_owner[0:SLOTS-1];
    reg  [1:0]               ctx_owner [0:1];
    reg  [SLOT_W-1:0]        admit_ptr;
    reg  [SLOT_W-1:0]        release_ptr;
    integer                  i;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < SLOTS; i = i + 1) begin
                slot_owner[i] <= OWN_NONE;
            end
            ctx_owner[0] <= OWN_NONE;
            ctx_owner[1] <= OWN_NONE;
            admit_ptr    <= {SLOT_W{1'b0}};
            release_ptr  <= {SLOT_W{1'b0}};
        end else begin
            if (in_fill_valid) begin
                slot_owner[in_fill_slot] <= OWN_LOOP;
            end
            if (in_rej_valid) begin
                slot_owner[in_rej_slot] <= OWN_EGRESS;
            end
            if (lp_done_valid && !ctrl_abort) begin
                slot_owner[lp_done_slot] <= OWN_EGRESS;
                ctx_owner[lp_done_ctx]   <= OWN_EGRESS;
            end
            if (eg_ctx_release_valid && !ctrl_abort) begin
                ctx_owner[eg_ctx_release_ctx] <= OWN_NONE;
            end
            if (ctrl_abort) begin
                for (i = 0; i < SLOTS; i = i + 1) begin
                    if (slot_owner[i] != OWN_NONE) begin
                        slot_owner[i] <= OWN_EGRESS;
                    end
                end
                ctx_owner[0] <= OWN_NONE;
                ctx_owner[1] <= OWN_NONE;
            end
            if (eg_release_valid) begin
                slot_owner[eg_release_slot] <= OWN_NONE;
                release_ptr                 <= (release_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : release_ptr + 1'b1;
            end
            if (in_admit_valid) begin
                slot_owner[in_admit_slot] <= OWN_INGRESS;
                admit_ptr                 <= (admit_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : admit_ptr + 1'b1;
            end
        end
    end

    // Order and uniqueness of the tags
    always @(posedge clk) begin
        if (rst_n) begin
            assert (tag_count <= SLOTS);
            assert (!stat_tvalid || tag_count != 0);
            assert (!stat_tvalid || stat_tdata[`SRG_STAT_TAG] == tag_fifo[tag_rd]);
            assert (!bits_tvalid || tag_count != 0);
            assert (!(bits_tvalid && stat_tvalid));
        end
    end

    // Ownership of slots and contexts
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!in_admit_valid || (in_admit_slot == admit_ptr && slot_owner[in_admit_slot] == OWN_NONE));
            assert (!eg_release_valid || (eg_release_slot == release_ptr && slot_owner[eg_release_slot] == OWN_EGRESS));
            assert (!in_fill_valid || slot_owner[in_fill_slot] == OWN_INGRESS);
            assert (!in_rej_valid || slot_owner[in_rej_slot] == OWN_INGRESS);
            assert (!lp_done_valid || ctrl_abort || (slot_owner[lp_done_slot] == OWN_LOOP && ctx_owner[lp_done_ctx] != OWN_EGRESS));
            assert (!eg_ctx_release_valid || ctrl_abort || ctx_owner[eg_ctx_release_ctx] == OWN_EGRESS);
            assert (!eq_start || ctrl_abort || (slot_owner[eq_slot] == OWN_LOOP && ctx_owner[eq_ctx] != OWN_EGRESS));
            assert (!dec_start || ctrl_abort || (slot_owner[dec_slot] == OWN_LOOP && ctx_owner[dec_ctx] != OWN_EGRESS));
            assert (!eg_slot_wr_en || ctrl_abort || slot_owner[eg_wr_slot] == OWN_EGRESS);
            assert (!eg_slot_rd_en || slot_owner[eg_rd_slot] == OWN_EGRESS);
            assert (!eg_dm_rd_en || ctrl_abort || ctx_owner[eg_dm_rd_ctx] == OWN_EGRESS);
            assert (slots_busy == {slot_owner[2] != OWN_NONE, slot_owner[1] != OWN_NONE, slot_owner[0] != OWN_NONE});
        end
    end

    // Reachable ends
    always @(posedge clk) begin
        if (rst_n) begin
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_DECODED);
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_ABORTED);
        end
    end

`ifdef FLOW_BOUND
    // A responsive environment gets every frame out in bounded time
    //
    // Samples come every cycle, acceptance stays on and each frame runs one
    // pass of one iteration.
    localparam BOUND = `FLOW_BOUND;

    always @(*) begin
        assume (ctrl_enable && !ctrl_flush && !ctrl_abort && env_sym_valid);
        assume (env_desc_data[`SRG_DESC_OUTER] == 3'd0 && env_desc_data[`SRG_DESC_INNER] == 2'd0);
    end

    always @(posedge clk) begin
        if (rst_n) begin
            assert (head_age < BOUND);
        end
    end
`endif

endmodule
