// Exchange code checker

`include "srg_defs.vh"
`include "srg_chk.svh"

module srg_xcode_chk #(
    parameter RAMS       = 8,
    parameter BANK_CODES = 8
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [                       RAMS-1:0] ram_wr_en,
    input wire [                       RAMS-1:0] ram_eq_wr,
    input wire [RAMS*BANK_CODES*`SRG_XCODE_W-1:0] ram_wr_data
);

    localparam CODE_W = `SRG_XCODE_W;
    localparam IDX_W = `SRG_XCODE_IDX_W;
    localparam BANK_W = BANK_CODES * CODE_W;

    // Find the sub-bank words that hold a negative zero
    logic [RAMS-1:0] negative_zero;

    always_comb begin
        for (int ram = 0; ram < RAMS; ram++) begin
            negative_zero[ram] = 1'b0;
            for (int slot = 0; slot < BANK_CODES; slot++) begin
                if (ram_wr_data[ram*BANK_W+slot*CODE_W+`SRG_XCODE_SIGN] &&
                    ram_wr_data[ram*BANK_W+slot*CODE_W+:IDX_W] == '0) begin
                    negative_zero[ram] = 1'b1;
                end
            end
        end
    end

    // Check no side writes a negative zero into a sub-bank
    a_eq_no_negative_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(|(ram_wr_en & ram_eq_wr & negative_zero)))
    else `SRG_CHK_FAIL("assertion failed")

    a_dec_no_negative_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(|(ram_wr_en & ~ram_eq_wr & negative_zero)))
    else `SRG_CHK_FAIL("assertion failed")

    // Check write enables are known
    a_write_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(ram_wr_en))
    else `SRG_CHK_FAIL("assertion failed")

    // Find the writing sub-banks with unknown data bits
    logic [RAMS-1:0] unknown_data;

    always_comb begin
        for (int ram = 0; ram < RAMS; ram++) begin
            unknown_data[ram] = ram_wr_en[ram] === 1'b1 &&
                $isunknown(ram_wr_data[ram*BANK_W+:BANK_W]);
        end
    end

    // Check written words are known
    //
    // The negative zero search reads an unknown bit as 0, so it cannot see
    // an unknown word, which is checked here.
    a_write_data_known :
    assert property (@(posedge clk) disable iff (!rst_n) unknown_data == '0)
    else `SRG_CHK_FAIL($sformatf("written words hold unknown bits at sub-banks %b", $sampled(unknown_data)))

endmodule

bind srg_ileave srg_xcode_chk #(
    .RAMS      (CTXS * BANKS),
    .BANK_CODES(BANK_LLRS)
) u_xcode_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ram_wr_en  ({
        g_ctx[1].g_sub[3].ram_wr_en,
        g_ctx[1].g_sub[2].ram_wr_en,
        g_ctx[1].g_sub[1].ram_wr_en,
        g_ctx[1].g_sub[0].ram_wr_en,
        g_ctx[0].g_sub[3].ram_wr_en,
        g_ctx[0].g_sub[2].ram_wr_en,
        g_ctx[0].g_sub[1].ram_wr_en,
        g_ctx[0].g_sub[0].ram_wr_en
    }),
    .ram_eq_wr  ({
        g_ctx[1].g_sub[3].eq_wr_sel,
        g_ctx[1].g_sub[2].eq_wr_sel,
        g_ctx[1].g_sub[1].eq_wr_sel,
        g_ctx[1].g_sub[0].eq_wr_sel,
        g_ctx[0].g_sub[3].eq_wr_sel,
        g_ctx[0].g_sub[2].eq_wr_sel,
        g_ctx[0].g_sub[1].eq_wr_sel,
        g_ctx[0].g_sub[0].eq_wr_sel
    }),
    .ram_wr_data({
        g_ctx[1].g_sub[3].ram_wr_data,
        g_ctx[1].g_sub[2].ram_wr_data,
        g_ctx[1].g_sub[1].ram_wr_data,
        g_ctx[1].g_sub[0].ram_wr_data,
        g_ctx[0].g_sub[3].ram_wr_data,
        g_ctx[0].g_sub[2].ram_wr_data,
        g_ctx[0].g_sub[1].ram_wr_data,
        g_ctx[0].g_sub[0].ram_wr_data
    })
);
