// Code profile checks

`include "srg_defs.vh"

module srg_prof_check (
    input wire clk,
    input wire rst_n,

    input  wire                  start,
    input  wire [           1:0] start_sel,
    output wire                  busy,
    output wire [           1:0] sel,
    input  wire [`SRG_HDR_W-1:0] hdr,

    output wire                       rd_en,
    input  wire                       rd_ready,
    output wire [`SRG_ENT_ADDR_W-1:0] rd_addr,
    input  wire [     `SRG_ENT_W-1:0] rd_data,

    output wire                  done,
    output wire [`SRG_CHK_W-1:0] err
);

    localparam HDR_W = `SRG_HDR_W;
    localparam ENT_ADDR_W = `SRG_ENT_ADDR_W;
    localparam NENT_MAX = `SRG_NENT_MAX;
    localparam CHK_W = `SRG_CHK_W;
    localparam COLS = `SRG_NB_MAX;
    localparam LAYER_EDGES = `SRG_ROW_BLOCKS_MAX;
    localparam WORDS_MAX = `SRG_NMAX / 32;
    localparam COUNT_W = ENT_ADDR_W + 1;
    localparam EDGE_W = 6;
    localparam ENT_W = `SRG_ENT_W;

    // Walk state
    reg                walk_busy_reg;
    reg                walk_busy_next;
    reg  [        1:0] walk_sel_reg;
    reg  [        1:0] walk_sel_next;
    reg  [COUNT_W-1:0] walk_addr_reg;
    reg  [COUNT_W-1:0] walk_addr_next;
    reg                walk_data_valid_reg;
    reg                walk_data_valid_next;
    reg                walk_data_final_reg;
    reg                walk_data_final_next;
    reg  [   COLS-1:0] walk_layer_reg;
    reg  [   COLS-1:0] walk_layer_next;
    reg  [   COLS-1:0] walk_used_reg;
    reg  [   COLS-1:0] walk_used_next;
    reg  [ EDGE_W-1:0] walk_edges_reg;
    reg  [ EDGE_W-1:0] walk_edges_next;
    reg  [COUNT_W-1:0] walk_layers_reg;
    reg  [COUNT_W-1:0] walk_layers_next;
    reg  [  CHK_W-1:0] walk_err_reg;
    reg  [  CHK_W-1:0] walk_err_next;

    // Header checks of the profile under walk
    wire [  HDR_W-1:0] walk_hdr;
    wire [        3:0] walk_zdiv;
    wire [        6:0] walk_nb;
    wire [        4:0] walk_mb;
    wire [        1:0] walk_ilv;
    wire [        4:0] walk_scale;
    wire [        8:0] walk_nent;
    wire [       10:0] walk_words;
    wire [COUNT_W-1:0] walk_count;
    wire [  CHK_W-1:0] hdr_err;

    assign walk_hdr = hdr;
    assign walk_zdiv = walk_hdr[`SRG_HDR_ZDIV];
    assign walk_nb = walk_hdr[`SRG_HDR_NB];
    assign walk_mb = walk_hdr[`SRG_HDR_MB];
    assign walk_ilv = walk_hdr[`SRG_HDR_ILV];
    assign walk_scale = walk_hdr[`SRG_HDR_SCALE];
    assign walk_nent = walk_hdr[`SRG_HDR_NENT];
    assign walk_words = walk_nb * walk_zdiv;
    assign walk_count = (walk_nent > NENT_MAX) ? NENT_MAX : walk_nent;

    assign hdr_err[`SRG_CHK_ZDIV] = (walk_zdiv == 4'd0) | (walk_zdiv > `SRG_ZDIV_MAX);
    assign hdr_err[`SRG_CHK_NB] = (walk_nb < 7'd2) | (walk_nb > `SRG_NB_MAX);
    assign hdr_err[`SRG_CHK_MB]      = (walk_mb == 5'd0) | (walk_mb > `SRG_MB_MAX) | ({2'b00, walk_mb} >= walk_nb);
    assign hdr_err[`SRG_CHK_NMAX] = ({21'd0, walk_words} > WORDS_MAX);
    assign hdr_err[`SRG_CHK_NENT] = (walk_nent == 9'd0) | (walk_nent > NENT_MAX);
    assign hdr_err[`SRG_CHK_ILV]     = (walk_ilv == 2'd3) | ((walk_ilv == `SRG_ILV_M2) & walk_nb[0]) | ((walk_ilv == `SRG_ILV_M4) & (walk_nb[1:0] != 2'b00));
    assign hdr_err[`SRG_CHK_SCALE] = (walk_scale == 5'd0) | (walk_scale > 5'd16);
    assign hdr_err[CHK_W-1:`SRG_CHK_COL] = {(CHK_W - `SRG_CHK_COL) {1'b0}};

    // Entry checks, one entry a cycle
    wire [        5:0] ent_col;
    wire [        7:0] ent_shift;
    wire               ent_last;
    wire [   COLS-1:0] ent_col_bit;
    wire [   COLS-1:0] cols_below_nb;
    wire [  CHK_W-1:0] ent_err;
    wire [   COLS-1:0] used_final;
    wire [COUNT_W-1:0] layers_final;
    wire               last_final;
    wire [  CHK_W-1:0] end_err;
    wire [  CHK_W-1:0] walk_result;
    wire               walk_end;
    wire [  ENT_W-1:0] walk_ent;

    assign ent_col = walk_ent[`SRG_ENT_COL];
    assign ent_shift = walk_ent[`SRG_ENT_SHIFT];
    assign ent_last = walk_ent[`SRG_ENT_LAST];
    assign ent_col_bit = {{(COLS - 1) {1'b0}}, 1'b1} << ent_col;

    assign ent_err[`SRG_CHK_COL] = ({1'b0, ent_col} >= walk_nb);
    assign ent_err[`SRG_CHK_SHIFT] = ({1'b0, ent_shift} >= {walk_zdiv, 5'b00000});
    assign ent_err[`SRG_CHK_ROW_DEG] = (walk_edges_reg >= LAYER_EDGES);
    assign ent_err[`SRG_CHK_REPEAT] = |(walk_layer_reg & ent_col_bit);
    assign ent_err[`SRG_CHK_LAYERS] = 1'b0;
    assign ent_err[`SRG_CHK_UNUSED] = 1'b0;
    assign ent_err[`SRG_CHK_COL-1:0] = {`SRG_CHK_COL{1'b0}};

    // Checks at the end of the list
    assign cols_below_nb = (walk_nb >= COLS) ? {COLS{1'b1}} : ({{(COLS - 1) {1'b0}}, 1'b1} << walk_nb) - 1'b1;
    assign used_final = walk_data_valid_reg ? (walk_used_reg | ent_col_bit) : walk_used_reg;
    assign layers_final = walk_data_valid_reg ? (walk_layers_reg + ent_last) : walk_layers_reg;
    assign last_final = walk_data_valid_reg & ent_last;

    assign end_err[`SRG_CHK_LAYERS]  = (walk_count == {COUNT_W{1'b0}}) | (layers_final != {4'd0, walk_mb}) | ~last_final;
    assign end_err[`SRG_CHK_UNUSED] = |(cols_below_nb & ~used_final);
    assign end_err[`SRG_CHK_REPEAT] = 1'b0;
    assign end_err[`SRG_CHK_ROW_DEG:0] = {(`SRG_CHK_ROW_DEG + 1) {1'b0}};

    assign walk_result = hdr_err | walk_err_next | end_err;

    // Walk sequence
    wire                  walk_rd_en;
    wire                  walk_rd_fire;
    wire [ENT_ADDR_W-1:0] walk_rd_addr;

    assign walk_ent = rd_data;
    assign rd_en = walk_rd_en;
    assign rd_addr = walk_rd_addr;
    assign walk_rd_en = walk_busy_reg & (walk_addr_reg < walk_count);
    assign walk_rd_fire = walk_rd_en & rd_ready;
    assign walk_rd_addr = walk_addr_reg[ENT_ADDR_W-1:0];
    assign walk_end     = walk_busy_reg & ((walk_count == {COUNT_W{1'b0}}) | (walk_data_valid_reg & walk_data_final_reg));

    always @(*) begin
        walk_busy_next       = walk_busy_reg;
        walk_sel_next        = walk_sel_reg;
        walk_addr_next       = walk_addr_reg;
        walk_data_valid_next = walk_rd_fire;
        walk_data_final_next = walk_rd_fire & (walk_addr_reg == walk_count - 1'b1);
        walk_layer_next      = walk_layer_reg;
        walk_used_next       = walk_used_reg;
        walk_edges_next      = walk_edges_reg;
        walk_layers_next     = walk_layers_reg;
        walk_err_next        = walk_err_reg;

        // Start a new list
        if (start) begin
            walk_busy_next   = 1'b1;
            walk_sel_next    = start_sel;
            walk_addr_next   = {COUNT_W{1'b0}};
            walk_layer_next  = {COLS{1'b0}};
            walk_used_next   = {COLS{1'b0}};
            walk_edges_next  = {EDGE_W{1'b0}};
            walk_layers_next = {COUNT_W{1'b0}};
            walk_err_next    = {CHK_W{1'b0}};
        end

        // Issue the next entry read, unless the port is taken
        if (walk_rd_fire) begin
            walk_addr_next = walk_addr_reg + 1'b1;
        end

        // Fold in the entry read last cycle
        if (walk_data_valid_reg) begin
            walk_err_next    = walk_err_reg | ent_err;
            walk_used_next   = walk_used_reg | ent_col_bit;
            walk_layers_next = walk_layers_reg + ent_last;
            if (ent_last) begin
                walk_layer_next = {COLS{1'b0}};
                walk_edges_next = {EDGE_W{1'b0}};
            end else begin
                walk_layer_next = walk_layer_reg | ent_col_bit;
                walk_edges_next = walk_edges_reg + (walk_edges_reg < LAYER_EDGES);
            end
        end

        if (walk_end) begin
            walk_busy_next = 1'b0;
        end
    end

    // State
    always @(posedge clk) begin
        if (!rst_n) begin
            walk_busy_reg       <= 1'b0;
            walk_sel_reg        <= 2'd0;
            walk_addr_reg       <= {COUNT_W{1'b0}};
            walk_data_valid_reg <= 1'b0;
            walk_data_final_reg <= 1'b0;
            walk_layer_reg      <= {COLS{1'b0}};
            walk_used_reg       <= {COLS{1'b0}};
            walk_edges_reg      <= {EDGE_W{1'b0}};
            walk_layers_reg     <= {COUNT_W{1'b0}};
            walk_err_reg        <= {CHK_W{1'b0}};
        end else begin
            walk_busy_reg       <= walk_busy_next;
            walk_sel_reg        <= walk_sel_next;
            walk_addr_reg       <= walk_addr_next;
            walk_data_valid_reg <= walk_data_valid_next;
            walk_data_final_reg <= walk_data_final_next;
            walk_layer_reg      <= walk_layer_next;
            walk_used_reg       <= walk_used_next;
            walk_edges_reg      <= walk_edges_next;
            walk_layers_reg     <= walk_layers_next;
            walk_err_reg        <= walk_err_next;
        end
    end

    assign busy = walk_busy_reg;
    assign sel  = walk_sel_reg;
    assign done = walk_end;
    assign err  = walk_result;

endmodule
