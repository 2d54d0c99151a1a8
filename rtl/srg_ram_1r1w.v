// Two-port RAM wrapper

module srg_ram_1r1w #(
    parameter DEPTH = 512,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

    localparam ADDR_W = $clog2(DEPTH);
    localparam FLOP_MAX_BITS = 4096;
    localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);

    // Macro kinds, cheapest per bit first
    localparam KIND_RF128X64 = 0;
    localparam KIND_RF64X64 = 1;
    localparam KIND_RF32X46 = 2;
    localparam KINDS = 3;
    localparam FOLD_LOG2_MAX = 6;

    function integer macro_depth;
        input integer kind;
        begin
            case (kind)
                KIND_RF128X64: macro_depth = 128;
                KIND_RF64X64:  macro_depth = 64;
                default:       macro_depth = 32;
            endcase
        end
    endfunction

    function integer macro_width;
        input integer kind;
        begin
            case (kind)
                KIND_RF128X64: macro_width = 64;
                KIND_RF64X64:  macro_width = 64;
                default:       macro_width = 46;
            endcase
        end
    endfunction

    // Cell areas from the Liberty files, in thousandths of a square micron
    function integer macro_area;
        input integer kind;
        begin
            case (kind)
                KIND_RF128X64: macro_area = 275188;
                KIND_RF64X64:  macro_area = 229324;
                default:       macro_area = 82413;
            endcase
        end
    endfunction

    // Area of a tiling, or -1 where the fold does not fit
    //
    // A fold packs 2^fold_log2 words side by side in one macro word and
    // writes one of them through the write mask. It trades a read mux for
    // fewer macros on narrow arrays.
    function integer tiling_area;
        input integer depth;
        input integer width;
        input integer kind;
        input integer fold_log2;
        integer words_per_macro;
        integer rows;
        integer columns;
        begin
            words_per_macro = macro_depth(kind) << fold_log2;
            rows            = (depth + words_per_macro - 1) / words_per_macro;
            columns         = ((width << fold_log2) + macro_width(kind) - 1) / macro_width(kind);
            if (fold_log2 > 0 && (width << fold_log2) > macro_width(kind)) begin
                tiling_area = -1;
            end else begin
                tiling_area = rows * columns * macro_area(kind);
            end
        end
    endfunction

    // Pick the smallest tiling, the first on a tie
    function integer best_choice;
        input integer depth;
        input integer width;
        integer kind;
        integer fold_log2;
        integer area;
        integer best_area;
        begin
            best_choice = 0;
            best_area   = -1;
            for (kind = 0; kind < KINDS; kind = kind + 1) begin
                for (fold_log2 = 0; fold_log2 <= FOLD_LOG2_MAX; fold_log2 = fold_log2 + 1) begin
                    area = tiling_area(depth, width, kind, fold_log2);
                    if (area >= 0 && (best_area < 0 || area < best_area)) begin
                        best_area   = area;
                        best_choice = kind * (FOLD_LOG2_MAX + 1) + fold_log2;
                    end
                end
            end
        end
    endfunction

    localparam CHOICE = best_choice(DEPTH, WIDTH);
    localparam KIND = CHOICE / (FOLD_LOG2_MAX + 1);
    localparam FOLD_W = CHOICE % (FOLD_LOG2_MAX + 1);
    localparam FOLD = 1 << FOLD_W;
    localparam MACRO_DEPTH = macro_depth(KIND);
    localparam MACRO_WIDTH = macro_width(KIND);
    localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam ROW_WORDS = MACRO_DEPTH * FOLD;
    localparam ROWS = (DEPTH + ROW_WORDS - 1) / ROW_WORDS;
    localparam COLUMNS = (WIDTH * FOLD + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam ROW_SLOTS = (ROWS > 1) ? (1 << ROW_W) : 1;
    localparam LINE_W = COLUMNS * MACRO_WIDTH;
    localparam LANE_W = (FOLD > 1) ? FOLD_W : 1;

    // Address fields: row of macros, macro word, lane within the word
    localparam LANE_LSB = 0;
    localparam WORD_LSB = FOLD_W;
    localparam ROW_LSB = FOLD_W + MACRO_ADDR_W;
    localparam FULL_ADDR_W = ROW_LSB + ROW_W + ADDR_W + 1;

    generate
        if (USE_MACRO) begin : g_macro
            wire [     FULL_ADDR_W-1:0] rd_addr_full;
            wire [     FULL_ADDR_W-1:0] wr_addr_full;
            wire [    MACRO_ADDR_W-1:0] rd_word;
            wire [    MACRO_ADDR_W-1:0] wr_word;
            wire [           ROW_W-1:0] rd_row;
            wire [           ROW_W-1:0] wr_row;
            wire [          LANE_W-1:0] wr_lane;
            wire [          LINE_W-1:0] line_wr_data;
            wire [          LINE_W-1:0] line_wr_mask;
            wire [ROW_SLOTS*LINE_W-1:0] rows_rd_data;
            wire [          LINE_W-1:0] line_rd_data;

            // Split the addresses
            assign rd_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
            assign wr_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
            assign rd_word      = rd_addr_full[WORD_LSB+:MACRO_ADDR_W];
            assign wr_word      = wr_addr_full[WORD_LSB+:MACRO_ADDR_W];
            assign rd_row       = (ROWS > 1) ? rd_addr_full[ROW_LSB+:ROW_W] : {ROW_W{1'b0}};
            assign wr_row       = (ROWS > 1) ? wr_addr_full[ROW_LSB+:ROW_W] : {ROW_W{1'b0}};
            assign wr_lane      = (FOLD > 1) ? wr_addr_full[LANE_LSB+:LANE_W] : {LANE_W{1'b0}};

            // Spread the write word over the lanes
            genvar lane;
            for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_lane
                assign line_wr_data[lane*WIDTH+:WIDTH] = wr_data;
                assign line_wr_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == lane}};
            end

            // Tie off the unused top of the last column
            if (LINE_W > FOLD * WIDTH) begin : g_pad
                assign line_wr_data[LINE_W-1:FOLD*WIDTH] = {(LINE_W - FOLD * WIDTH) {1'b0}};
                assign line_wr_mask[LINE_W-1:FOLD*WIDTH] = {(LINE_W - FOLD * WIDTH) {1'b0}};
            end

            // Tile the macros
            genvar row;
            genvar column;
            for (row = 0; row < ROWS; row = row + 1) begin : g_row
                wire row_rd_en;
                wire row_wr_en;

                assign row_rd_en = rd_en & (rd_row == row);
                assign row_wr_en = wr_en & (wr_row == row);

                for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
                    wire [MACRO_WIDTH-1:0] tile_rd_data;
                    wire [MACRO_WIDTH-1:0] tile_wr_data;
                    wire [MACRO_WIDTH-1:0] tile_wr_mask;

                    assign tile_wr_data = line_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH];
                    assign tile_wr_mask = line_wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
                    assign rows_rd_data[row*LINE_W+column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;

                    if (KIND == KIND_RF128X64) begin : g_rf128x64
                        fakeregfile_128x64 u_macro (
                            .rclk     (clk),
                            .ren_in   (row_rd_en),
                            .raddr_in (rd_word),
                            .rdata_out(tile_rd_data),
                            .wclk     (clk),
                            .wen_in   (row_wr_en),
                            .waddr_in (wr_word),
                            .wdata_in (tile_wr_data),
                            .wmask_in (tile_wr_mask)
                        );
                    end else if (KIND == KIND_RF64X64) begin : g_rf64x64
                        fakeregfile_64x64 u_macro (
                            .rclk     (clk),
                            .ren_in   (row_rd_en),
                            .raddr_in (rd_word),
                            .rdata_out(tile_rd_data),
                            .wclk     (clk),
                            .wen_in   (row_wr_en),
                            .waddr_in (wr_word),
                            .wdata_in (tile_wr_data),
                            .wmask_in (tile_wr_mask)
                        );
                    end else if (KIND == KIND_RF32X46) begin : g_rf32x46
                        fakeregfile_32x46 u_macro (
                            .rclk     (clk),
                            .ren_in   (row_rd_en),
                            .raddr_in (rd_word),
                            .rdata_out(tile_rd_data),
                            .wclk     (clk),
                            .wen_in   (row_wr_en),
                            .waddr_in (wr_word),
                            .wdata_in (tile_wr_data),
                            .wmask_in (tile_wr_mask)
                        );
                    end
                end
            end

            // Select the row of the read
            if (ROWS > 1) begin : g_row_select
                reg [ROW_W-1:0] rd_row_reg;

                always @(posedge clk) begin
                    if (rd_en) begin
                        rd_row_reg <= rd_row;
                    end
                end

                // Fill the row slots past the last row
                //
                // Only an address at or above DEPTH selects them, and it
                // reads zero instead of running off the end of the bus.
                if (ROW_SLOTS > ROWS) begin : g_row_fill
                    assign rows_rd_data[ROW_SLOTS*LINE_W-1:ROWS*LINE_W] = {((ROW_SLOTS - ROWS) * LINE_W) {1'b0}};
                end

                assign line_rd_data = rows_rd_data[rd_row_reg*LINE_W+:LINE_W];
            end else begin : g_row_fixed
                assign line_rd_data = rows_rd_data;
            end

            // Select the read word
            if (FOLD > 1) begin : g_lane_select
                reg [LANE_W-1:0] rd_lane_reg;

                always @(posedge clk) begin
                    if (rd_en) begin
                        rd_lane_reg <= rd_addr_full[LANE_LSB+:LANE_W];
                    end
                end

                assign rd_data = line_rd_data[rd_lane_reg*WIDTH+:WIDTH];
            end else begin : g_lane_fixed
                assign rd_data = line_rd_data[WIDTH-1:0];
            end
        end else begin : g_flop
            reg [WIDTH-1:0] mem[0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            // Write port
            always @(posedge clk) begin
                if (wr_en) begin
                    mem[wr_addr] <= wr_data;
                end
            end

            // Read port, old data on a collision
            always @(posedge clk) begin
                if (rd_en) begin
                    rd_data_reg <= mem[rd_addr];
                end
            end

            assign rd_data = rd_data_reg;
        end
    endgenerate

endmodule
