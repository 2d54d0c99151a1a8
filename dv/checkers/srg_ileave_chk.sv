// Interleaver checker

`include "srg_defs.vh"
`include "srg_chk.svh"

module srg_ileave_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      eq_ctx,
    input wire [    `SRG_HDR_W-1:0] eq_hdr,
    input wire                      xe_rd_en,
    input wire [`SRG_XC_ADDR_W-1:0] xe_rd_addr,
    input wire                      xe_wr_en,
    input wire [`SRG_XC_ADDR_W-1:0] xe_wr_addr,
    input wire                      dec_ctx,
    input wire [    `SRG_HDR_W-1:0] dec_hdr,
    input wire                      xd_rd_en,
    input wire [`SRG_DM_ADDR_W-1:0] xd_rd_addr,
    input wire                      xd_wr_en,
    input wire [`SRG_DM_ADDR_W-1:0] xd_wr_addr,
    input wire                      dec_staged,
    input wire                      dec_stage_ctx,
    input wire [               7:0] ram_eq_rd,
    input wire [               7:0] ram_dec_rd,
    input wire [               7:0] ram_eq_wr,
    input wire [               7:0] ram_dec_wr
);

    logic eq_active;
    logic dec_active;
    int   eq_words;
    int   dec_words;

    assign eq_active = xe_rd_en | xe_wr_en;
    assign dec_active = xd_rd_en | xd_wr_en;

    // Words of the frame in each context
    assign eq_words = (int'(eq_hdr[`SRG_HDR_NB]) * int'(eq_hdr[`SRG_HDR_ZDIV]) * 32) / `SRG_XC_LLRS;
    assign dec_words = (int'(dec_hdr[`SRG_HDR_NB]) * int'(dec_hdr[`SRG_HDR_ZDIV]) * 32) / `SRG_LANES;

    // Check the enables are known
    a_enables_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {xe_rd_en, xe_wr_en, xd_rd_en, xd_wr_en}
    ))
    else `SRG_CHK_FAIL("assertion failed")

    // Check the two sides use different contexts
    a_ctx_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        (eq_active && dec_active) |-> (eq_ctx != dec_ctx))
    else `SRG_CHK_FAIL("assertion failed")

    // Check a staged decoder access stays outside the equalizer's context
    //
    // Decoder reads and writes reach the RAMs a cycle after the port, so a
    // context must not pass to the equalizer in between.
    a_staged_ctx_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        (eq_active && dec_staged) |-> (eq_ctx != dec_stage_ctx))
    else `SRG_CHK_FAIL("assertion failed")

    // Check each sub-bank port serves one side at a time
    for (genvar ram = 0; ram < 8; ram++) begin : g_ram
        a_rd_one_side :
        assert property (@(posedge clk) disable iff (!rst_n) !(ram_eq_rd[ram] && ram_dec_rd[ram]))
        else `SRG_CHK_FAIL("assertion failed")

        a_wr_one_side :
        assert property (@(posedge clk) disable iff (!rst_n) !(ram_eq_wr[ram] && ram_dec_wr[ram]))
        else `SRG_CHK_FAIL("assertion failed")
    end

    // Check the header of an active side is a legal interleaver
    a_eq_ilv :
    assert property (@(posedge clk) disable iff (!rst_n)
        eq_active |-> (eq_hdr[`SRG_HDR_ILV] != 2'd3))
    else `SRG_CHK_FAIL("assertion failed")

    a_dec_ilv :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_active |-> (dec_hdr[`SRG_HDR_ILV] != 2'd3))
    else `SRG_CHK_FAIL("assertion failed")

    // Check the decoder header has settled a cycle before an access
    //
    // The interleaver registers its decoder-side frame values from the
    // header, so an access in the cycle in which the header changes would
    // use the old frame.
    a_dec_hdr_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_active |-> $stable(dec_hdr))
    else `SRG_CHK_FAIL("assertion failed")

    // Check the equalizer header has settled before an access past word 0
    //
    // The full build registers the column group sizes from the header. Word
    // 0 sits in group 0 whatever the frame, so only it may come with a new
    // header.
    if (`SRG_LANES == `SRG_XC_LLRS) begin : g_eq_settled
        a_eq_hdr_settled :
        assert property (@(posedge clk) disable iff (!rst_n)
            (eq_active && !$stable(eq_hdr)) |->
                ((!xe_rd_en || xe_rd_addr == '0) && (!xe_wr_en || xe_wr_addr == '0)))
        else `SRG_CHK_FAIL("assertion failed")
    end

    // Check addresses stay inside the frame
    a_xe_rd_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        xe_rd_en |-> (int'(xe_rd_addr) < eq_words))
    else `SRG_CHK_FAIL("assertion failed")

    a_xe_wr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        xe_wr_en |-> (int'(xe_wr_addr) < eq_words))
    else `SRG_CHK_FAIL("assertion failed")

    a_xd_rd_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        xd_rd_en |-> (int'(xd_rd_addr) < dec_words))
    else `SRG_CHK_FAIL("assertion failed")

    a_xd_wr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        xd_wr_en |-> (int'(xd_wr_addr) < dec_words))
    else `SRG_CHK_FAIL("assertion failed")

endmodule

bind srg_ileave srg_ileave_chk u_ileave_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eq_ctx(eq_ctx),
    .eq_hdr(eq_hdr),
    .xe_rd_en(xe_rd_en),
    .xe_rd_addr(xe_rd_addr),
    .xe_wr_en(xe_wr_en),
    .xe_wr_addr(xe_wr_addr),
    .dec_ctx(dec_ctx),
    .dec_hdr(dec_hdr),
    .xd_rd_en(xd_rd_en),
    .xd_rd_addr(xd_rd_addr),
    .xd_wr_en(xd_wr_en),
    .xd_wr_addr(xd_wr_addr),
    .dec_staged(|{dec_rd_en_reg, dec_wr_en_reg}),
    .dec_stage_ctx(dec_stage_ctx_reg),
    .ram_eq_rd({
        g_ctx[1].g_sub[3].eq_rd_sel,
        g_ctx[1].g_sub[2].eq_rd_sel,
        g_ctx[1].g_sub[1].eq_rd_sel,
        g_ctx[1].g_sub[0].eq_rd_sel,
        g_ctx[0].g_sub[3].eq_rd_sel,
        g_ctx[0].g_sub[2].eq_rd_sel,
        g_ctx[0].g_sub[1].eq_rd_sel,
        g_ctx[0].g_sub[0].eq_rd_sel
    }),
    .ram_dec_rd({
        g_ctx[1].g_sub[3].dec_rd_sel,
        g_ctx[1].g_sub[2].dec_rd_sel,
        g_ctx[1].g_sub[1].dec_rd_sel,
        g_ctx[1].g_sub[0].dec_rd_sel,
        g_ctx[0].g_sub[3].dec_rd_sel,
        g_ctx[0].g_sub[2].dec_rd_sel,
        g_ctx[0].g_sub[1].dec_rd_sel,
        g_ctx[0].g_sub[0].dec_rd_sel
    }),
    .ram_eq_wr({
        g_ctx[1].g_sub[3].eq_wr_sel,
        g_ctx[1].g_sub[2].eq_wr_sel,
        g_ctx[1].g_sub[1].eq_wr_sel,
        g_ctx[1].g_sub[0].eq_wr_sel,
        g_ctx[0].g_sub[3].eq_wr_sel,
        g_ctx[0].g_sub[2].eq_wr_sel,
        g_ctx[0].g_sub[1].eq_wr_sel,
        g_ctx[0].g_sub[0].eq_wr_sel
    }),
    .ram_dec_wr({
        g_ctx[1].g_sub[3].dec_wr_sel,
        g_ctx[1].g_sub[2].dec_wr_sel,
        g_ctx[1].g_sub[1].dec_wr_sel,
        g_ctx[1].g_sub[0].dec_wr_sel,
        g_ctx[0].g_sub[3].dec_wr_sel,
        g_ctx[0].g_sub[2].dec_wr_sel,
        g_ctx[0].g_sub[1].dec_wr_sel,
        g_ctx[0].g_sub[0].dec_wr_sel
    })
);
