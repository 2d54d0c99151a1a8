// Mutant m038, faulted digit table of srg_cancel behind its index levels

`include "srg_defs.vh"

module m038_digits (
    input  wire [`SRG_XCODE_IDX_W-1:0] index,
    output wire [                 6:0] digits
);

    localparam CODES = `SRG_XCODE_LEVELS;
    localparam MAG_W = `SRG_XCODE_MAG_W;
    localparam LEVEL_W = 3;
    localparam DIGITS_W = 7;

    function [LEVEL_W-1:0] soft_level;
        input [MAG_W-1:0] magnitude;
        begin
            case (magnitude)
                5'd0:       soft_level = 3'd0;
                5'd1:       soft_level = 3'd1;
                5'd2:       soft_level = 3'd2;
                5'd3:       soft_level = 3'd3;
                5'd4:       soft_level = 3'd4;
                5'd5, 5'd6: soft_level = 3'd5;
                5'd7, 5'd8: soft_level = 3'd6;
                default:    soft_level = 3'd7;
            endcase
        end
    endfunction

    function [CODES*LEVEL_W-1:0] index_levels;
        input [`SRG_XCODE_TABLE_W-1:0] magnitudes;
        integer q;
        begin
            index_levels = {(CODES * LEVEL_W) {1'b0}};
            for (q = 0; q < CODES; q = q + 1) begin
                index_levels[q*LEVEL_W+:LEVEL_W] = soft_level(magnitudes[q*MAG_W+:MAG_W]);
            end
        end
    endfunction

    localparam [CODES*LEVEL_W-1:0] INDEX_LEVELS = index_levels(`SRG_LAMBDA_D);

    function [DIGITS_W-1:0] level_digits;
        input [LEVEL_W-1:0] level;
        begin
            case (level)
                3'd0:    level_digits = 7'b0_000_000;  // 0
                3'd1:    level_digits = 7'b0001001;
                3'd2:    level_digits = 7'b1_010_001;  // 8 - 1
                3'd3:    level_digits = 7'b0_010_010;  // 8 + 2
                3'd4:    level_digits = 7'b0_010_100;  // 8 + 4
                3'd5:    level_digits = 7'b1_100_010;  // 16 - 2
                3'd6:    level_digits = 7'b1_100_001;  // 16 - 1
                default: level_digits = 7'b0_100_000;  // 16
            endcase
        end
    endfunction

    // level_reg of srg_cancel, cut here, holds level_next of the cycle before
    assign digits = level_digits(INDEX_LEVELS[index*LEVEL_W+:LEVEL_W]);

endmodule
