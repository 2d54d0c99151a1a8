// Equalizer step tags

`ifndef SRG_EQ_TAGS_VH
`define SRG_EQ_TAGS_VH

// A-priori pair of a symbol, two exchange codes
`define SRG_EQ_PRIOR_W (2 * `SRG_XCODE_W)

// Fields of the tag that travels with each sample
`define SRG_EQ_TAG_VALID 0
`define SRG_EQ_TAG_WINDOW 1
`define SRG_EQ_TAG_FIRST 2
`define SRG_EQ_TAG_BANK 3
`define SRG_EQ_TAG_OFFSET 7:4
`define SRG_EQ_TAG_HIGH 10:8
`define SRG_EQ_TAG_ADDR 10:4
`define SRG_EQ_TAG_ADDR_LSB 4
`define SRG_EQ_TAG_WORD_LSB 11
`define SRG_EQ_TAG_WORD_W (`SRG_XC_ADDR_W)
`define SRG_EQ_TAG_PRIOR_LSB (`SRG_EQ_TAG_WORD_LSB + `SRG_EQ_TAG_WORD_W)
`define SRG_EQ_TAG_PRIOR_W (`SRG_EQ_PRIOR_W)
`define SRG_EQ_TAG_HALF (`SRG_EQ_TAG_PRIOR_LSB + `SRG_EQ_TAG_PRIOR_W)
`define SRG_EQ_TAG_PRIOR2_LSB (`SRG_EQ_TAG_HALF + 1)
`define SRG_EQ_TAG_W (`SRG_EQ_TAG_PRIOR2_LSB + `SRG_XCODE_W)

// Widths of the code header fields NB and ZDIV
`define SRG_EQ_NB_W 7
`define SRG_EQ_ZDIV_W 4

// Widths inside the equalizer
`define SRG_EQ_STREAMS 4
`define SRG_EQ_SAMPLE_W (2 * `SRG_SAMPLE_W)
`define SRG_EQ_ENERGY_W 17
`define SRG_EQ_CLASSES (1 << (2 * `SRG_ISI_MEM))
`define SRG_EQ_SCALED_W 16
`define SRG_EQ_ALPHA_W (`SRG_STATES * `SRG_SM_W)
`define SRG_EQ_GAMMA_W (`SRG_BRANCHES * `SRG_BM_W)
`define SRG_EQ_ADDR_W (`SRG_WIN_LOG2)

// 8PSK steps: three exchange codes a symbol, two cycles a step
`define SRG_EQ_EXT_W (3 * `SRG_XCODE_W)
`define SRG_PSK8_MEM (`SRG_ISI_MEM - 1)
`define SRG_PSK8_STATES (1 << (3 * `SRG_PSK8_MEM))
`define SRG_PSK8_HALF_TURN ((`SRG_PSK8_MEM == 2) ? 36 : 4)
`define SRG_PSK8_CLASSES (1 << (3 * `SRG_PSK8_MEM))
`define SRG_PSK8_PERIOD (2 * (`SRG_WIN + `SRG_WARMUP))

// Cancellation context of a step: a-priori code pairs of symbols n-L-1 to n-L-4
`define SRG_EQ_CONTEXT_W (`SRG_EXTRA_TAPS * `SRG_EQ_PRIOR_W)
`define SRG_EQ_LOWER (`SRG_ISI_MEM + `SRG_EXTRA_TAPS)
`define SRG_CANCEL_LAT 2

`endif
