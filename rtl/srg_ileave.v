// Exchange contexts and interleaver

`include "srg_defs.vh"

module srg_ileave (
    input wire clk,
    input wire rst_n,

    input  wire                      eq_ctx,
    input  wire [    `SRG_HDR_W-1:0] eq_hdr,
    input  wire                      xe_rd_en,
    input  wire [`SRG_XC_ADDR_W-1:0] xe_rd_addr,
    output wire [`SRG_XC_DATA_W-1:0] xe_rd_data,
    input  wire                      xe_wr_en,
    input  wire [`SRG_XC_ADDR_W-1:0] xe_wr_addr,
    input  wire [`SRG_XC_DATA_W-1:0] xe_wr_data,

    input  wire                               dec_ctx,
    input  wire [             `SRG_HDR_W-1:0] dec_hdr,
    input  wire                               dec_abort,
    input  wire                               xd_rd_en,
    input  wire [         `SRG_DM_ADDR_W-1:0] xd_rd_addr,
    output wire [`SRG_LANES*`SRG_XCODE_W-1:0] xd_rd_data,
    input  wire                               xd_wr_en,
    input  wire [         `SRG_DM_ADDR_W-1:0] xd_wr_addr,
    input  wire [`SRG_LANES*`SRG_XCODE_W-1:0] xd_wr_data
);

    localparam CODE_W = `SRG_XCODE_W;
    localparam LANES = `SRG_LANES;
    localparam LANES_W = LANES * CODE_W;
    localparam WORD_LLRS = `SRG_XC_LLRS;
    localparam WORD_W = `SRG_XC_DATA_W;
    localparam ADDR_W = `SRG_XC_ADDR_W;
    localparam DM_ADDR_W = `SRG_DM_ADDR_W;
    localparam DEPTH = `SRG_XC_WORDS;
    localparam CTXS = `SRG_CTXS;
    localparam BANKS = 4;
    localparam BANK_LLRS = 8;
    localparam BANK_W = BANK_LLRS * CODE_W;
    localparam WIDE_LANES = (LANES == WORD_LLRS);

    // Reciprocal of Z/32 for the decoder address split
    //
    // floor(a * ceil(2^11 / zdiv) / 2^11) equals floor(a / zdiv) for every
    // a below 512 and zdiv from 1 to 8.
    localparam RECIP_SHIFT = 11;
    localparam RECIP_W = 12;
    localparam PROD_W = DM_ADDR_W + RECIP_SHIFT;
    localparam ZDIV_MAX = `SRG_ZDIV_MAX;
    localparam REM_W = 3;
    localparam SIZE_W = 12;

    function [RECIP_W-1:0] zdiv_recip;
        input [3:0] zdiv;
        begin
            case (zdiv)
                4'd1:    zdiv_recip = 12'd2048;
                4'd2:    zdiv_recip = 12'd1024;
                4'd3:    zdiv_recip = 12'd683;
                4'd4:    zdiv_recip = 12'd512;
                4'd5:    zdiv_recip = 12'd410;
                4'd6:    zdiv_recip = 12'd342;
                4'd7:    zdiv_recip = 12'd293;
                default: zdiv_recip = 12'd256;
            endcase
        end
    endfunction

    // Interleaver width, equalizer side
    wire [1:0] eq_ilv;

    assign eq_ilv = eq_hdr[`SRG_HDR_ILV];

    // Per-pass frame values, decoder side
    //
    // The header changes only when a pass starts, and every access comes at
    // least a cycle later (a_dec_hdr_settled in the checker), so these take
    // the header in every cycle and need no reset. This keeps the slot select
    // out of the address arithmetic.
    wire [                3:0] dec_zdiv;
    wire [                6:0] dec_nb;
    wire [                1:0] dec_ilv;
    reg  [          REM_W-1:0] dec_zdiv_low_reg;
    wire [          REM_W-1:0] dec_zdiv_low_next;
    reg  [        RECIP_W-1:0] dec_recip_reg;
    wire [        RECIP_W-1:0] dec_recip_next;
    reg  [                1:0] dec_ilv_reg;
    wire [                1:0] dec_ilv_next;
    reg  [                1:0] dec_phase_mask_reg;
    wire [                1:0] dec_phase_mask_next;
    wire [         SIZE_W-1:0] dec_col_words;
    reg  [ZDIV_MAX*SIZE_W-1:0] dec_rem_words_reg;
    reg  [ZDIV_MAX*SIZE_W-1:0] dec_rem_words_next;
    reg  [         SIZE_W-1:0] dec_group_words_reg;
    wire [         SIZE_W-1:0] dec_group_words_next;
    reg  [         SIZE_W-1:0] dec_group_words2_reg;
    wire [         SIZE_W-1:0] dec_group_words2_next;
    reg  [         SIZE_W-1:0] dec_group_words3_reg;
    wire [         SIZE_W-1:0] dec_group_words3_next;

    assign dec_zdiv              = dec_hdr[`SRG_HDR_ZDIV];
    assign dec_nb                = dec_hdr[`SRG_HDR_NB];
    assign dec_ilv               = dec_hdr[`SRG_HDR_ILV];
    assign dec_zdiv_low_next     = dec_zdiv[REM_W-1:0];
    assign dec_recip_next        = zdiv_recip(dec_zdiv);
    assign dec_ilv_next          = dec_ilv;
    assign dec_phase_mask_next   = ~(2'b11 << dec_ilv);
    assign dec_col_words         = {{(SIZE_W - 7) {1'b0}}, dec_nb} >> dec_ilv;
    assign dec_group_words_next  = dec_col_words * dec_zdiv;
    assign dec_group_words2_next = dec_group_words_next << 1;
    assign dec_group_words3_next = dec_group_words_next + dec_group_words2_next;

    // Tabulate the words of each possible remainder of the split
    integer remainder;

    always @(*) begin
        for (remainder = 0; remainder < ZDIV_MAX; remainder = remainder + 1) begin
            dec_rem_words_next[remainder*SIZE_W+:SIZE_W] = dec_col_words * remainder[REM_W-1:0];
        end
    end

    always @(posedge clk) begin
        dec_zdiv_low_reg     <= dec_zdiv_low_next;
        dec_recip_reg        <= dec_recip_next;
        dec_ilv_reg          <= dec_ilv_next;
        dec_phase_mask_reg   <= dec_phase_mask_next;
        dec_rem_words_reg    <= dec_rem_words_next;
        dec_group_words_reg  <= dec_group_words_next;
        dec_group_words2_reg <= dec_group_words2_next;
        dec_group_words3_reg <= dec_group_words3_next;
    end

    // Split decoder addresses into a / (Z/32) and a mod (Z/32)
    //
    // The remainder is below 8, so it is taken modulo 8 from the low bits of
    // the quotient alone.
    wire [   PROD_W-1:0] rd_product;
    wire [   PROD_W-1:0] wr_product;
    wire [DM_ADDR_W-1:0] rd_quot;
    wire [DM_ADDR_W-1:0] wr_quot;
    wire [    REM_W-1:0] rd_rem;
    wire [    REM_W-1:0] wr_rem;
    wire [   SIZE_W-1:0] rd_rem_words;
    wire [   SIZE_W-1:0] wr_rem_words;

    assign rd_product   = xd_rd_addr * dec_recip_reg;
    assign wr_product   = xd_wr_addr * dec_recip_reg;
    assign rd_quot      = rd_product[PROD_W-1:RECIP_SHIFT];
    assign wr_quot      = wr_product[PROD_W-1:RECIP_SHIFT];
    assign rd_rem       = xd_rd_addr[REM_W-1:0] - rd_quot[REM_W-1:0] * dec_zdiv_low_reg;
    assign wr_rem       = xd_wr_addr[REM_W-1:0] - wr_quot[REM_W-1:0] * dec_zdiv_low_reg;
    assign rd_rem_words = dec_rem_words_reg[rd_rem*SIZE_W+:SIZE_W];
    assign wr_rem_words = dec_rem_words_reg[wr_rem*SIZE_W+:SIZE_W];

    // Bank ports of each side, one entry per sub-bank
    wire [            BANKS-1:0] eq_bank_wr_en;
    wire [     BANKS*BANK_W-1:0] eq_bank_wr_data;
    wire [            BANKS-1:0] dec_bank_rd_en;
    wire [     BANKS*ADDR_W-1:0] dec_bank_rd_addr;
    wire [            BANKS-1:0] dec_bank_wr_en;
    wire [     BANKS*ADDR_W-1:0] dec_bank_wr_addr;
    wire [     BANKS*BANK_W-1:0] dec_bank_wr_data;

    // Read side state of the RAM reads
    reg                          eq_rd_valid_reg;
    wire                         eq_rd_valid_next;
    reg                          eq_rd_ctx_reg;
    wire                         eq_rd_ctx_next;
    reg                          dec_rd_ctx_reg;
    wire                         dec_rd_ctx_next;
    reg  [           WORD_W-1:0] xe_rd_data_reg;
    wire [           WORD_W-1:0] xe_rd_data_next;

    // RAM read data of the context each side reads
    wire [CTXS*BANKS*BANK_W-1:0] ram_rd_data;
    wire [     BANKS*BANK_W-1:0] eq_bank_rd_data;
    wire [     BANKS*BANK_W-1:0] dec_bank_rd_data;

    assign eq_bank_rd_data  = ram_rd_data[eq_rd_ctx_reg*BANKS*BANK_W+:BANKS*BANK_W];
    assign dec_bank_rd_data = ram_rd_data[dec_rd_ctx_reg*BANKS*BANK_W+:BANKS*BANK_W];

    generate
        if (WIDE_LANES) begin : g_wide
            // Column group rotation of an equalizer word
            //
            // The column group of word a is the count of group sizes at or
            // below a, and it turns the sub-block order by 4/m per group.
            wire [       1:0] eq_rd_group;
            wire [       1:0] eq_wr_group;
            wire [       1:0] eq_rd_rot;
            wire [       1:0] eq_wr_rot;
            reg  [       1:0] eq_rd_rot_reg;
            wire [       1:0] eq_rd_rot_next;

            wire [       3:0] eq_zdiv;
            wire [       6:0] eq_nb;
            wire [SIZE_W-1:0] eq_col_words;
            reg  [       1:0] eq_ilv_reg;
            wire [       1:0] eq_ilv_next;
            reg  [SIZE_W-1:0] eq_group_words_reg;
            wire [SIZE_W-1:0] eq_group_words_next;
            reg  [SIZE_W-1:0] eq_group_words2_reg;
            wire [SIZE_W-1:0] eq_group_words2_next;
            reg  [SIZE_W-1:0] eq_group_words3_reg;
            wire [SIZE_W-1:0] eq_group_words3_next;
            wire [SIZE_W-1:0] eq_rd_word;
            wire [SIZE_W-1:0] eq_wr_word;

            // Register the group sizes per pass
            //
            // Word 0 lies in group 0 of every frame, so an access to it may
            // come with a new header (a_eq_hdr_settled in the checker).
            assign eq_zdiv = eq_hdr[`SRG_HDR_ZDIV];
            assign eq_nb = eq_hdr[`SRG_HDR_NB];
            assign eq_col_words = {{(SIZE_W - 7) {1'b0}}, eq_nb} >> eq_ilv;
            assign eq_ilv_next = eq_ilv;
            assign eq_group_words_next = eq_col_words * eq_zdiv;
            assign eq_group_words2_next = eq_group_words_next << 1;
            assign eq_group_words3_next = eq_group_words_next + eq_group_words2_next;

            always @(posedge clk) begin
                eq_ilv_reg          <= eq_ilv_next;
                eq_group_words_reg  <= eq_group_words_next;
                eq_group_words2_reg <= eq_group_words2_next;
                eq_group_words3_reg <= eq_group_words3_next;
            end

            assign eq_rd_word = {{(SIZE_W - ADDR_W) {1'b0}}, xe_rd_addr};
            assign eq_wr_word = {{(SIZE_W - ADDR_W) {1'b0}}, xe_wr_addr};
            assign eq_rd_group = {1'b0, eq_rd_word >= eq_group_words_reg} + {1'b0, eq_rd_word >= eq_group_words2_reg} + {1'b0, eq_rd_word >= eq_group_words3_reg};
            assign eq_wr_group = {1'b0, eq_wr_word >= eq_group_words_reg} + {1'b0, eq_wr_word >= eq_group_words2_reg} + {1'b0, eq_wr_word >= eq_group_words3_reg};
            assign eq_rd_rot = eq_rd_group << (2'd2 - eq_ilv_reg);
            assign eq_wr_rot = eq_wr_group << (2'd2 - eq_ilv_reg);
            assign eq_rd_rot_next = eq_rd_rot;

            always @(posedge clk) begin
                if (!rst_n) begin
                    eq_rd_rot_reg <= 2'd0;
                end else begin
                    eq_rd_rot_reg <= eq_rd_rot_next;
                end
            end

            // Turn equalizer writes into sub-bank order
            genvar bank;
            for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_eq_bank
                localparam [1:0] BANK_ID = bank;
                wire [1:0] wr_block;
                wire [1:0] rd_source;

                assign wr_block = BANK_ID - eq_wr_rot;
                assign rd_source = BANK_ID + eq_rd_rot_reg;
                assign eq_bank_wr_en[bank] = xe_wr_en;
                assign eq_bank_wr_data[bank*BANK_W+:BANK_W] = xe_wr_data[wr_block*BANK_W+:BANK_W];
                assign xe_rd_data_next[bank*BANK_W+:BANK_W] = eq_bank_rd_data[rd_source*BANK_W+:BANK_W];
            end

            // Decoder word b k + q, with k = Z/32 and h = b mod m
            wire [DM_ADDR_W-1:0] rd_block_row;
            wire [DM_ADDR_W-1:0] wr_block_row;
            wire [          1:0] rd_phase;
            wire [          1:0] wr_phase;
            reg  [          1:0] dec_rd_ilv_reg;
            wire [          1:0] dec_rd_ilv_next;
            reg  [          1:0] dec_rd_phase_reg;
            wire [          1:0] dec_rd_phase_next;

            assign rd_block_row = rd_quot >> dec_ilv_reg;
            assign wr_block_row = wr_quot >> dec_ilv_reg;
            assign rd_phase = rd_quot[1:0] & dec_phase_mask_reg;
            assign wr_phase = wr_quot[1:0] & dec_phase_mask_reg;
            assign dec_rd_ilv_next = dec_ilv_reg;
            assign dec_rd_phase_next = rd_phase;

            always @(posedge clk) begin
                if (!rst_n) begin
                    dec_rd_ilv_reg   <= 2'd0;
                    dec_rd_phase_reg <= 2'd0;
                end else begin
                    dec_rd_ilv_reg   <= dec_rd_ilv_next;
                    dec_rd_phase_reg <= dec_rd_phase_next;
                end
            end

            // Place the m pieces of a decoder word
            //
            // Piece j covers lanes p with p mod m = j. It holds 32/m
            // transmitted LLRs of column q + j Z/32, at offset (32/m) h of
            // word base + j W, where W is the words of one column group. Its
            // sub-blocks sit turned by j 4/m, so sub-bank t serves the piece
            // j = (t / (4/m) - h) mod m.
            for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_dec_bank
                localparam [1:0] BANK_ID = bank;
                wire    [         1:0] rd_piece;
                wire    [         1:0] wr_piece;
                reg     [  SIZE_W-1:0] rd_offset;
                reg     [  SIZE_W-1:0] wr_offset;
                wire    [  SIZE_W-1:0] rd_group_addr;
                wire    [  SIZE_W-1:0] wr_group_addr;
                wire    [  SIZE_W-1:0] rd_addr;
                wire    [  SIZE_W-1:0] wr_addr;
                wire    [  BANK_W-1:0] wr_data;
                reg     [4*BANK_W-1:0] wr_data_of_phase;
                reg     [         1:0] phase_piece;
                integer                phase;
                integer                slot;
                integer                block;
                integer                llr;
                integer                lane;

                assign rd_piece = ((BANK_ID >> (2'd2 - dec_ilv_reg)) - rd_phase) & dec_phase_mask_reg;
                assign wr_piece = ((BANK_ID >> (2'd2 - dec_ilv_reg)) - wr_phase) & dec_phase_mask_reg;

                // Select the column group offset
                always @(*) begin
                    case (rd_piece)
                        2'd0:    rd_offset = {SIZE_W{1'b0}};
                        2'd1:    rd_offset = dec_group_words_reg;
                        2'd2:    rd_offset = dec_group_words2_reg;
                        default: rd_offset = dec_group_words3_reg;
                    endcase
                    case (wr_piece)
                        2'd0:    wr_offset = {SIZE_W{1'b0}};
                        2'd1:    wr_offset = dec_group_words_reg;
                        2'd2:    wr_offset = dec_group_words2_reg;
                        default: wr_offset = dec_group_words3_reg;
                    endcase
                end

                // Add the remainder's words last, because they settle last
                assign rd_group_addr = {{(SIZE_W - DM_ADDR_W) {1'b0}}, rd_block_row} + rd_offset;
                assign wr_group_addr = {{(SIZE_W - DM_ADDR_W) {1'b0}}, wr_block_row} + wr_offset;
                assign rd_addr = rd_rem_words + rd_group_addr;
                assign wr_addr = wr_rem_words + wr_group_addr;
                assign dec_bank_rd_en[bank] = xd_rd_en;
                assign dec_bank_wr_en[bank] = xd_wr_en;
                assign dec_bank_rd_addr[bank*ADDR_W+:ADDR_W] = rd_addr[ADDR_W-1:0];
                assign dec_bank_wr_addr[bank*ADDR_W+:ADDR_W] = wr_addr[ADDR_W-1:0];
                assign dec_bank_wr_data[bank*BANK_W+:BANK_W] = wr_data;

                // Gather the lanes of one sub-bank for every phase
                //
                // The lane of each slot depends on the phase and the static
                // width only, so the late phase picks among four ready words.
                always @(*) begin
                    for (phase = 0; phase < 4; phase = phase + 1) begin
                        phase_piece = ((BANK_ID >> (2'd2 - dec_ilv_reg)) - phase[1:0]) & dec_phase_mask_reg;
                        for (slot = 0; slot < BANK_LLRS; slot = slot + 1) begin
                            block = (bank - ({30'd0, phase_piece} << (2 - dec_ilv_reg))) & 3;
                            llr = block * BANK_LLRS + slot - (phase << (5 - dec_ilv_reg));
                            lane = (llr << dec_ilv_reg) + {30'd0, phase_piece};
                            wr_data_of_phase[(phase*BANK_LLRS+slot)*CODE_W+:CODE_W] = xd_wr_data[(lane&(LANES-1))*CODE_W+:CODE_W];
                        end
                    end
                end

                assign wr_data = wr_data_of_phase[wr_phase*BANK_W+:BANK_W];
            end

            // Find the sub-bank slot of each lane a cycle ahead of the data
            //
            // The read data leaves the interleaver without a register, so the
            // lane mux takes a registered select.
            localparam SOURCE_W = 5;

            reg     [LANES*SOURCE_W-1:0] dec_data_source_reg;
            reg     [LANES*SOURCE_W-1:0] dec_data_source_next;
            reg     [               4:0] source_llr;
            reg     [               1:0] source_piece;
            reg     [               1:0] source_bank;
            integer                      source_lane;

            always @(*) begin
                for (source_lane = 0; source_lane < LANES; source_lane = source_lane + 1) begin
                    source_piece = source_lane[1:0] & ~(2'b11 << dec_rd_ilv_reg);
                    source_llr = (source_lane[4:0] >> dec_rd_ilv_reg) + ({3'd0, dec_rd_phase_reg} << (3'd5 - {1'b0, dec_rd_ilv_reg}));
                    source_bank = source_llr[4:3] + (source_piece << (2'd2 - dec_rd_ilv_reg));
                    dec_data_source_next[source_lane*SOURCE_W+:SOURCE_W] = {
                        source_bank, source_llr[2:0]
                    };
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    dec_data_source_reg <= {(LANES * SOURCE_W) {1'b0}};
                end else begin
                    dec_data_source_reg <= dec_data_source_next;
                end
            end

            // Spread the sub-banks over the lanes
            reg     [LANES_W-1:0] rd_lanes;
            integer               rd_lane;

            always @(*) begin
                for (rd_lane = 0; rd_lane < LANES; rd_lane = rd_lane + 1) begin
                    rd_lanes[rd_lane*CODE_W+:CODE_W] = dec_bank_rd_data[dec_data_source_reg[rd_lane*SOURCE_W+:SOURCE_W]*CODE_W+:CODE_W];
                end
            end

            assign xd_rd_data = rd_lanes;
        end else begin : g_narrow
            // Bank layout by interleaver width
            //
            // The eight lanes of a decoder word lie in one transmitted word,
            // at offsets s + (4/m) p with s below 4/m beyond the piece start.
            // Sub-bank g holds offsets (32/m) (g / (4/m)) + (4/m) u +
            // g mod (4/m) in slot u, so a decoder word is one whole sub-bank
            // word and lane p is slot p.
            reg     [       1:0] eq_rd_ilv_reg;
            wire    [       1:0] eq_rd_ilv_next;
            reg     [WORD_W-1:0] eq_wr_scatter;
            reg     [WORD_W-1:0] eq_rd_gather;
            integer              eq_bank;
            integer              eq_slot;
            integer              eq_llr;

            assign eq_rd_ilv_next = eq_ilv;

            always @(posedge clk) begin
                if (!rst_n) begin
                    eq_rd_ilv_reg <= 2'd0;
                end else begin
                    eq_rd_ilv_reg <= eq_rd_ilv_next;
                end
            end

            // Scatter equalizer writes over the sub-banks
            always @(*) begin
                for (eq_bank = 0; eq_bank < BANKS; eq_bank = eq_bank + 1) begin
                    for (eq_slot = 0; eq_slot < BANK_LLRS; eq_slot = eq_slot + 1) begin
                        eq_llr = ((eq_bank >> (2 - eq_ilv)) << (5 - eq_ilv)) + (eq_slot << (2 - eq_ilv)) + (eq_bank & ~(-1 << (2 - eq_ilv)));
                        eq_wr_scatter[(eq_bank * BANK_LLRS + eq_slot)*CODE_W+:CODE_W] = xe_wr_data[(eq_llr & (WORD_LLRS - 1))*CODE_W+:CODE_W];
                    end
                end
            end

            // Gather equalizer reads from the sub-banks
            always @(*) begin
                for (eq_llr = 0; eq_llr < WORD_LLRS; eq_llr = eq_llr + 1) begin
                    eq_bank = ((eq_llr >> (5 - eq_rd_ilv_reg)) << (2 - eq_rd_ilv_reg)) + (eq_llr & ~(-1 << (2 - eq_rd_ilv_reg)));
                    eq_slot = (eq_llr & ~(-1 << (5 - eq_rd_ilv_reg))) >> (2 - eq_rd_ilv_reg);
                    eq_rd_gather[eq_llr*CODE_W+:CODE_W] = eq_bank_rd_data[((eq_bank & 3) * BANK_LLRS + (eq_slot & 7))*CODE_W+:CODE_W];
                end
            end

            assign eq_bank_wr_en   = {BANKS{xe_wr_en}};
            assign eq_bank_wr_data = eq_wr_scatter;
            assign xe_rd_data_next = eq_rd_gather;

            // Decoder word b k + q, with k = Z/8 and q = qq Z/32 + r
            wire [DM_ADDR_W-1:0] rd_block_row;
            wire [DM_ADDR_W-1:0] wr_block_row;
            wire [          1:0] rd_quarter;
            wire [          1:0] wr_quarter;
            wire [          1:0] rd_bank;
            wire [          1:0] wr_bank;
            reg  [   SIZE_W-1:0] rd_offset;
            reg  [   SIZE_W-1:0] wr_offset;
            wire [   SIZE_W-1:0] rd_group_addr;
            wire [   SIZE_W-1:0] wr_group_addr;
            wire [   SIZE_W-1:0] rd_addr;
            wire [   SIZE_W-1:0] wr_addr;
            reg  [          1:0] dec_rd_bank_reg;
            wire [          1:0] dec_rd_bank_next;
            reg  [          1:0] dec_data_bank_reg;

            assign rd_block_row = rd_quot >> ({1'b0, dec_ilv_reg} + 3'd2);
            assign wr_block_row = wr_quot >> ({1'b0, dec_ilv_reg} + 3'd2);
            assign rd_quarter = rd_quot[1:0];
            assign wr_quarter = wr_quot[1:0];
            assign rd_bank      = ((rd_quot[3:2] & dec_phase_mask_reg) << (2'd2 - dec_ilv_reg)) | (rd_quarter >> dec_ilv_reg);
            assign wr_bank      = ((wr_quot[3:2] & dec_phase_mask_reg) << (2'd2 - dec_ilv_reg)) | (wr_quarter >> dec_ilv_reg);

            // Select the column group offset
            always @(*) begin
                case (rd_quarter & dec_phase_mask_reg)
                    2'd0:    rd_offset = {SIZE_W{1'b0}};
                    2'd1:    rd_offset = dec_group_words_reg;
                    2'd2:    rd_offset = dec_group_words2_reg;
                    default: rd_offset = dec_group_words3_reg;
                endcase
                case (wr_quarter & dec_phase_mask_reg)
                    2'd0:    wr_offset = {SIZE_W{1'b0}};
                    2'd1:    wr_offset = dec_group_words_reg;
                    2'd2:    wr_offset = dec_group_words2_reg;
                    default: wr_offset = dec_group_words3_reg;
                endcase
            end

            // Add the remainder's words last, because they settle last
            assign rd_group_addr    = {{(SIZE_W - DM_ADDR_W) {1'b0}}, rd_block_row} + rd_offset;
            assign wr_group_addr    = {{(SIZE_W - DM_ADDR_W) {1'b0}}, wr_block_row} + wr_offset;
            assign rd_addr          = rd_rem_words + rd_group_addr;
            assign wr_addr          = wr_rem_words + wr_group_addr;
            assign dec_rd_bank_next = rd_bank;

            always @(posedge clk) begin
                if (!rst_n) begin
                    dec_rd_bank_reg   <= 2'd0;
                    dec_data_bank_reg <= 2'd0;
                end else begin
                    dec_rd_bank_reg   <= dec_rd_bank_next;
                    dec_data_bank_reg <= dec_rd_bank_reg;
                end
            end

            genvar bank;
            for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_dec_bank
                assign dec_bank_rd_en[bank] = xd_rd_en & (rd_bank == bank);
                assign dec_bank_wr_en[bank] = xd_wr_en & (wr_bank == bank);
                assign dec_bank_rd_addr[bank*ADDR_W+:ADDR_W] = rd_addr[ADDR_W-1:0];
                assign dec_bank_wr_addr[bank*ADDR_W+:ADDR_W] = wr_addr[ADDR_W-1:0];
                assign dec_bank_wr_data[bank*BANK_W+:BANK_W] = xd_wr_data;
            end

            assign xd_rd_data = dec_bank_rd_data[dec_data_bank_reg*BANK_W+:BANK_W];
        end
    endgenerate

    // Decoder stage ahead of the RAMs
    //
    // The address split and the lane placement fill most of a cycle, so the
    // decoder's sub-bank reads and writes are registered here and reach the
    // RAMs one cycle after the port. Its read data leaves without an output
    // register, which keeps the read latency at two cycles, and a decoder
    // read still sees every decoder write of an earlier cycle. An abort drops
    // the write that is being staged.
    reg  [       BANKS-1:0] dec_rd_en_reg;
    reg  [BANKS*ADDR_W-1:0] dec_rd_addr_reg;
    reg  [       BANKS-1:0] dec_wr_en_reg;
    wire [       BANKS-1:0] dec_wr_en_next;
    reg  [BANKS*ADDR_W-1:0] dec_wr_addr_reg;
    reg  [BANKS*BANK_W-1:0] dec_wr_data_reg;
    reg                     dec_stage_ctx_reg;

    assign dec_wr_en_next = dec_bank_wr_en & {BANKS{~dec_abort}};

    always @(posedge clk) begin
        if (!rst_n) begin
            dec_rd_en_reg     <= {BANKS{1'b0}};
            dec_wr_en_reg     <= {BANKS{1'b0}};
            dec_stage_ctx_reg <= 1'b0;
        end else begin
            dec_rd_en_reg     <= dec_bank_rd_en;
            dec_wr_en_reg     <= dec_wr_en_next;
            dec_stage_ctx_reg <= dec_ctx;
        end
    end

    always @(posedge clk) begin
        dec_rd_addr_reg <= dec_bank_rd_addr;
        dec_wr_addr_reg <= dec_bank_wr_addr;
        dec_wr_data_reg <= dec_bank_wr_data;
    end

    // Context RAMs, each sub-bank served by the side that owns its context
    genvar ctx;
    genvar sub;
    generate
        for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
            for (sub = 0; sub < BANKS; sub = sub + 1) begin : g_sub
                wire              eq_rd_sel;
                wire              eq_wr_sel;
                wire              dec_rd_sel;
                wire              dec_wr_sel;
                wire              ram_rd_en;
                wire [ADDR_W-1:0] ram_rd_addr;
                wire              ram_wr_en;
                wire [ADDR_W-1:0] ram_wr_addr;
                wire [BANK_W-1:0] ram_wr_data;

                assign eq_rd_sel = xe_rd_en & (eq_ctx == ctx);
                assign eq_wr_sel = eq_bank_wr_en[sub] & (eq_ctx == ctx);
                assign dec_rd_sel = dec_rd_en_reg[sub] & (dec_stage_ctx_reg == ctx);
                assign dec_wr_sel = dec_wr_en_reg[sub] & (dec_stage_ctx_reg == ctx);
                assign ram_rd_en = eq_rd_sel | dec_rd_sel;
                assign ram_rd_addr = eq_rd_sel ? xe_rd_addr : dec_rd_addr_reg[sub*ADDR_W+:ADDR_W];
                assign ram_wr_en = eq_wr_sel | dec_wr_sel;
                assign ram_wr_addr = eq_wr_sel ? xe_wr_addr : dec_wr_addr_reg[sub*ADDR_W+:ADDR_W];
                assign ram_wr_data = eq_wr_sel ? eq_bank_wr_data[sub*BANK_W+:BANK_W] : dec_wr_data_reg[sub*BANK_W+:BANK_W];

                srg_ram_1r1w #(
                    .DEPTH(DEPTH),
                    .WIDTH(BANK_W)
                ) u_ram (
                    .clk    (clk),
                    .rd_en  (ram_rd_en),
                    .rd_addr(ram_rd_addr),
                    .rd_data(ram_rd_data[(ctx*BANKS+sub)*BANK_W+:BANK_W]),
                    .wr_en  (ram_wr_en),
                    .wr_addr(ram_wr_addr),
                    .wr_data(ram_wr_data)
                );
            end
        end
    endgenerate

    // Read pipeline
    assign eq_rd_valid_next = xe_rd_en;
    assign eq_rd_ctx_next   = eq_ctx;
    assign dec_rd_ctx_next  = dec_stage_ctx_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            eq_rd_valid_reg <= 1'b0;
            eq_rd_ctx_reg   <= 1'b0;
            dec_rd_ctx_reg  <= 1'b0;
        end else begin
            eq_rd_valid_reg <= eq_rd_valid_next;
            eq_rd_ctx_reg   <= eq_rd_ctx_next;
            dec_rd_ctx_reg  <= dec_rd_ctx_next;
        end
    end

    // Equalizer output register, loaded only after a read
    always @(posedge clk) begin
        if (eq_rd_valid_reg) begin
            xe_rd_data_reg <= xe_rd_data_next;
        end
    end

    assign xe_rd_data = xe_rd_data_reg;

endmodule
