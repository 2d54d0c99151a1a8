// Equalizer

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_eq (
    input wire clk,
    input wire rst_n,

    input  wire                    eq_start,
    input  wire                    eq_ctx,
    input  wire                    eq_first_pass,
    input  wire                    eq_abort,
    input  wire                    eq_psk8,
    output wire                    eq_done,
    output wire                    eq_busy,
    input  wire [ `SRG_DESC_W-1:0] eq_desc,
    input  wire [  `SRG_HDR_W-1:0] eq_hdr,
    input  wire [ `SRG_TAPS_W-1:0] eq_taps,
    input  wire [`SRG_EXTRA_W-1:0] eq_extra,

    output wire                        eq_sym_rd_en,
    output wire [`SRG_SLOT_ADDR_W-1:0] eq_sym_rd_addr,
    input  wire [`SRG_SLOT_DATA_W-1:0] eq_sym_rd_data,

    output wire                      xe_rd_en,
    output wire [`SRG_XC_ADDR_W-1:0] xe_rd_addr,
    input  wire [`SRG_XC_DATA_W-1:0] xe_rd_data,
    output wire                      xe_wr_en,
    output wire [`SRG_XC_ADDR_W-1:0] xe_wr_addr,
    output wire [`SRG_XC_DATA_W-1:0] xe_wr_data
);

    localparam TAG_W = `SRG_EQ_TAG_W;
    localparam GAMMA_W = `SRG_EQ_GAMMA_W;
    localparam ALPHA_W = `SRG_EQ_ALPHA_W;
    localparam ADDR_W = `SRG_EQ_ADDR_W;
    localparam WORD_W = `SRG_EQ_TAG_WORD_W;
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam EXT_W = `SRG_EQ_EXT_W;
    localparam STREAMS = `SRG_EQ_STREAMS;
    localparam SAMPLE_W = `SRG_EQ_SAMPLE_W;
    localparam CONTEXT_W = `SRG_EQ_CONTEXT_W;
    localparam CONTEXT8_W = `SRG_EQ_CONTEXT8_W;

    genvar k;

    // Pass control and streams
    wire                          table_start;
    wire                          table_done;
    wire                          fwd_clear;
    wire [  STREAMS*SAMPLE_W-1:0] stream_sample;
    wire [   STREAMS*PRIOR_W-1:0] stream_prior;
    wire [     STREAMS*TAG_W-1:0] stream_tag;
    wire [ STREAMS*CONTEXT_W-1:0] stream_context;
    wire [STREAMS*CONTEXT8_W-1:0] stream_context8;
    wire [  STREAMS*SAMPLE_W-1:0] cancel_sample;
    wire [   STREAMS*PRIOR_W-1:0] cancel_prior;
    wire [     STREAMS*TAG_W-1:0] cancel_tag;
    wire [     STREAMS*TAG_W-1:0] metric_tag;
    wire [   STREAMS*GAMMA_W-1:0] metric_gamma;
    wire [                   1:0] llr_valid;
    wire [          2*WORD_W-1:0] llr_word;
    wire [               2*4-1:0] llr_offset;
    wire [           2*EXT_W-1:0] llr_ext;

    // Modulation of the pass
    //
    // srg_loop changes the slot with eq_start, so eq_psk8 is valid only from
    // the start cycle. The register loads in every cycle in which both
    // schedules are idle, the start cycle included, and the start itself is
    // routed by eq_psk8. Every unit then sees the pass's mode from the first
    // busy cycle until the pass ends.
    wire                          idle;
    wire                          psk8;
    reg                           psk8_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            psk8_reg <= `SRG_MOD_QPSK;
        end else if (idle) begin
            psk8_reg <= eq_psk8;
        end
    end

    assign psk8 = psk8_reg;

    // Reset the datapath units with an abort
    //
    // The steps still in flight are dropped, so a pass that starts in the
    // next cycle may change the mode with no step of the old mode in a unit.
    wire unit_rst_n;

    assign unit_rst_n = rst_n && !eq_abort;

    srg_bcjr_ctl u_ctl (
        .clk           (clk),
        .rst_n         (rst_n),
        .psk8          (psk8),
        .start_psk8    (eq_psk8),
        .eq_start      (eq_start),
        .eq_first_pass (eq_first_pass),
        .eq_abort      (eq_abort),
        .eq_done       (eq_done),
        .eq_busy       (eq_busy),
        .idle          (idle),
        .hdr_nb        (eq_hdr[`SRG_HDR_NB]),
        .hdr_zdiv      (eq_hdr[`SRG_HDR_ZDIV]),
        .eq_sym_rd_en  (eq_sym_rd_en),
        .eq_sym_rd_addr(eq_sym_rd_addr),
        .eq_sym_rd_data(eq_sym_rd_data),
        .xe_rd_en      (xe_rd_en),
        .xe_rd_addr    (xe_rd_addr),
        .xe_rd_data    (xe_rd_data),
        .xe_wr_en      (xe_wr_en),
        .xe_wr_addr    (xe_wr_addr),
        .xe_wr_data    (xe_wr_data),
        .table_start   (table_start),
        .table_done    (table_done),
        .fwd_clear     (fwd_clear),
        .m_sample      (stream_sample),
        .m_prior       (stream_prior),
        .m_tag         (stream_tag),
        .m_context     (stream_context),
        .m_context8    (stream_context8),
        .llr_valid     (llr_valid),
        .llr_word      (llr_word),
        .llr_offset    (llr_offset),
        .llr_ext       (llr_ext)
    );

    // Cancel the extra taps in each stream
    generate
        for (k = 0; k < STREAMS; k = k + 1) begin : g_cancel
            srg_cancel u_cancel (
                .clk        (clk),
                .rst_n      (unit_rst_n),
                .table_start(table_start),
                .psk8       (psk8),
                .extra      (eq_extra),
                .main_tap   (eq_taps[2*`SRG_ISI_MEM*`SRG_TAP_W+:2*`SRG_TAP_W]),
                .s_sample   (stream_sample[k*SAMPLE_W+:SAMPLE_W]),
                .s_prior    (stream_prior[k*PRIOR_W+:PRIOR_W]),
                .s_tag      (stream_tag[k*TAG_W+:TAG_W]),
                .s_context  (stream_context[k*CONTEXT_W+:CONTEXT_W]),
                .s_context8 (stream_context8[k*CONTEXT8_W+:CONTEXT8_W]),
                .m_sample   (cancel_sample[k*SAMPLE_W+:SAMPLE_W]),
                .m_prior    (cancel_prior[k*PRIOR_W+:PRIOR_W]),
                .m_tag      (cancel_tag[k*TAG_W+:TAG_W])
            );
        end
    endgenerate

    // Clear the backward metrics in cycle 0 of an 8PSK step only
    //
    // The 8PSK schedule holds FIRST in both cycles of a step, and srg_acs_bwd
    // takes the clear from cycle 0. A QPSK tag never has HALF set.
    wire [2*TAG_W-1:0] backward_tag;

    generate
        for (k = 0; k < 2; k = k + 1) begin : g_backward_tag
            wire [TAG_W-1:0] tag;

            assign tag = metric_tag[(2*k+1)*TAG_W+:TAG_W];
            assign backward_tag[k*TAG_W+:TAG_W] = {
                tag[TAG_W-1:`SRG_EQ_TAG_FIRST+1],
                tag[`SRG_EQ_TAG_FIRST] && !tag[`SRG_EQ_TAG_HALF],
                tag[`SRG_EQ_TAG_FIRST-1:0]
            };
        end
    endgenerate

    srg_bmu u_bmu (
        .clk        (clk),
        .rst_n      (unit_rst_n),
        .table_start(table_start),
        .table_done (table_done),
        .psk8       (psk8),
        .sigma      (eq_desc[`SRG_DESC_SCALE]),
        .taps       (eq_taps),
        .s_sample   (cancel_sample),
        .s_prior    (cancel_prior),
        .s_tag      (cancel_tag),
        .m_tag      (metric_tag),
        .m_gamma    (metric_gamma)
    );

    // Engine 0
    wire               alpha0_rd_en;
    wire               alpha0_rd_bank;
    wire [ ADDR_W-1:0] alpha0_rd_addr;
    wire [ALPHA_W-1:0] alpha0_rd_data;
    wire               beta0_valid;
    wire               beta0_window;
    wire [ WORD_W-1:0] beta0_word;
    wire [        3:0] beta0_offset;
    wire               beta0_half;
    wire [  EXT_W-1:0] beta0_prior;
    wire [ALPHA_W-1:0] beta0;

    srg_acs_fwd u_fwd0 (
        .clk     (clk),
        .rst_n   (unit_rst_n),
        .clear   (fwd_clear),
        .psk8    (psk8),
        .s_valid (metric_tag[0*TAG_W+`SRG_EQ_TAG_VALID]),
        .s_half  (metric_tag[0*TAG_W+`SRG_EQ_TAG_HALF]),
        .s_window(metric_tag[0*TAG_W+`SRG_EQ_TAG_WINDOW]),
        .s_bank  (metric_tag[0*TAG_W+`SRG_EQ_TAG_BANK]),
        .s_addr  (metric_tag[0*TAG_W+`SRG_EQ_TAG_ADDR_LSB+:ADDR_W]),
        .s_gamma (metric_gamma[0*GAMMA_W+:GAMMA_W]),
        .rd_en   (alpha0_rd_en),
        .rd_bank (alpha0_rd_bank),
        .rd_addr (alpha0_rd_addr),
        .rd_alpha(alpha0_rd_data)
    );

    srg_acs_bwd u_bwd0 (
        .clk     (clk),
        .rst_n   (unit_rst_n),
        .psk8    (psk8),
        .s_tag   (backward_tag[0*TAG_W+:TAG_W]),
        .s_gamma (metric_gamma[1*GAMMA_W+:GAMMA_W]),
        .rd_en   (alpha0_rd_en),
        .rd_bank (alpha0_rd_bank),
        .rd_addr (alpha0_rd_addr),
        .m_valid (beta0_valid),
        .m_half  (beta0_half),
        .m_window(beta0_window),
        .m_word  (beta0_word),
        .m_offset(beta0_offset),
        .m_prior (beta0_prior),
        .m_beta  (beta0)
    );

    srg_llr u_llr0 (
        .clk     (clk),
        .rst_n   (unit_rst_n),
        .psk8    (psk8),
        .s_valid (beta0_valid),
        .s_window(beta0_window),
        .s_half  (beta0_half),
        .s_word  (beta0_word),
        .s_offset(beta0_offset),
        .s_prior (beta0_prior),
        .s_alpha (alpha0_rd_data),
        .s_beta  (beta0),
        .s_gamma (metric_gamma[1*GAMMA_W+:GAMMA_W]),
        .m_valid (llr_valid[0]),
        .m_word  (llr_word[0*WORD_W+:WORD_W]),
        .m_offset(llr_offset[0*4+:4]),
        .m_ext   (llr_ext[0*EXT_W+:EXT_W])
    );

    // Engine 1
    wire               alpha1_rd_en;
    wire               alpha1_rd_bank;
    wire [ ADDR_W-1:0] alpha1_rd_addr;
    wire [ALPHA_W-1:0] alpha1_rd_data;
    wire               beta1_valid;
    wire               beta1_window;
    wire [ WORD_W-1:0] beta1_word;
    wire [        3:0] beta1_offset;
    wire               beta1_half;
    wire [  EXT_W-1:0] beta1_prior;
    wire [ALPHA_W-1:0] beta1;

    srg_acs_fwd u_fwd1 (
        .clk     (clk),
        .rst_n   (unit_rst_n),
        .clear   (fwd_clear),
        .psk8    (psk8),
        .s_valid (metric_tag[2*TAG_W+`SRG_EQ_TAG_VALID]),
        .s_half  (metric_tag[2*TAG_W+`SRG_EQ_TAG_HALF]),
        .s_window(metric_tag[2*TAG_W+`SRG_EQ_TAG_WINDOW]),
        .s_bank  (metric_tag[2*TAG_W+`SRG_EQ_TAG_BANK]),
        .s_addr  (metric_tag[2*TAG_W+`SRG_EQ_TAG_ADDR_LSB+:ADDR_W]),
        .s_gamma (metric_gamma[2*GAMMA_W+:GAMMA_W]),
        .rd_en   (alpha1_rd_en),
        .rd_bank (alpha1_rd_bank),
        .rd_addr (alpha1_rd_addr),
        .rd_alpha(alpha1_rd_data)
    );

    srg_acs_bwd u_bwd1 (
        .clk     (clk),
        .rst_n   (unit_rst_n),
        .psk8    (psk8),
        .s_tag   (backward_tag[1*TAG_W+:TAG_W]),
        .s_gamma (metric_gamma[3*GAMMA_W+:GAMMA_W]),
        .rd_en   (alpha1_rd_en),
        .rd_bank (alpha1_rd_bank),
        .rd_addr (alpha1_rd_addr),
        .m_valid (beta1_valid),
        .m_half  (beta1_half),
        .m_window(beta1_window),
        .m_word  (beta1_word),
        .m_offset(beta1_offset),
        .m_prior (beta1_prior),
        .m_beta  (beta1)
    );

    srg_llr u_llr1 (
        .clk     (clk),
        .rst_n   (unit_rst_n),
        .psk8    (psk8),
        .s_valid (beta1_valid),
        .s_window(beta1_window),
        .s_half  (beta1_half),
        .s_word  (beta1_word),
        .s_offset(beta1_offset),
        .s_prior (beta1_prior),
        .s_alpha (alpha1_rd_data),
        .s_beta  (beta1),
        .s_gamma (metric_gamma[3*GAMMA_W+:GAMMA_W]),
        .m_valid (llr_valid[1]),
        .m_word  (llr_word[1*WORD_W+:WORD_W]),
        .m_offset(llr_offset[1*4+:4]),
        .m_ext   (llr_ext[1*EXT_W+:EXT_W])
    );

endmodule
