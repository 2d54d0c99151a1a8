// Mutant m069, original level table of srg_cancel

`include "srg_defs.vh"

module m069_levels (
    output wire [`SRG_XCODE_LEVELS*3-1:0] levels
);

    localparam CODES = `SRG_XCODE_LEVELS;
    localparam MAG_W = `SRG_XCODE_MAG_W;
    localparam LEVEL_W = 3;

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

    assign levels = index_levels(`SRG_LAMBDA_D);

endmodule
