`verilator_config

// Each waiver has its reason on the line above it.

// Padded RAM addresses are wider than every field read from them
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ram_1r1w.v" -match "*_addr_full*"

// The pad bits of the last macro column are written as zero and never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ram_1r1w.v" -match "*line_rd_data*"

// APB byte-address bits [1:0] are ignored by the register map
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_regs.v" -match "*'s_apb_paddr'*"

// The interleaver reads only ZDIV, NB and ILV of a header, drops the fraction of the reciprocal product and keeps the word address of each sum
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ileave.v" -match "*'eq_hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ileave.v" -match "*'dec_hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ileave.v" -match "*_product'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ileave.v" -match "*'rd_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ileave.v" -match "*'wr_addr'*"

// The equalizer reads only the scale, NB and ZDIV, and its exchange port is already switched by eq_ctx in the decoder group
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_eq.v" -match "*eq_ctx*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_eq.v" -match "*eq_desc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_eq.v" -match "*eq_hdr*"

// The energy and sample power shifts drop the low product bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_bmu.v" -match "*scaled_mag*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_bmu_pipe.v" -match "*power*"

// The tap rotation drops the fraction bits of its rounded sums
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_bmu.v" -match "*'even_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_bmu.v" -match "*'odd_*"

// A backward stream folds its newest symbol, so in 8PSK the pair sums and penalties of u_0 = 4 to 7 are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_bmu_pipe.v" -match "*'low_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_bmu_pipe.v" -match "*'pen5_reg'*"

// The cancelled sums keep their fraction bits only for the carry, the 8PSK soft magnitudes fit five bits, and the limit flag is read only by a bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_cancel.v" -match "*'sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_cancel.v" -match "*'total'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_cancel.v" -match "*'rounded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_cancel.v" -match "*'sample_limited'*"

// The reduced build ignores tap 3
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_bmu.v" -match "*taps*"

// Reserved descriptor bits are ignored, and the flow units read only the header and descriptor fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ingress.v" -match "*'s_axis_desc_tdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ingress.v" -match "*'desc_words'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ingress.v" -match "*'desc_nent'*"

// The preamble reads only ESTIMATE and PERIODS of the estimation control, since the pilot path does not depend on the modulation
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_preamble.v" -match "*'head_ctrl'*"

// The reduced build snapshots only taps 0 to 2
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ingress.v" -match "*'desc_taps'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_loop.v" -match "*'desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_egress.v" -match "*'head_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_egress.v" -match "*'head_hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_egress.v" -match "*'pend_hdr'*"

// The last-block and last-group indices are computed at the width of the header fields and only their index bits are kept
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_egress.v" -match "*'pend_blocks'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_egress.v" -match "*'pend_k'*"

// The symbol count of an 8PSK frame keeps only the bits of the product above the binary point
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_bcjr_psk8.v" -match "*'product'*"

// The 8PSK symbol count of ingress reads only NB and ZDIV of the header, keeps only the bits of the product above the binary point, and keeps the last sample at the width of the sample index
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ingress.v" -match "*'psk8_hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ingress.v" -match "*'psk8_product'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_ingress.v" -match "*'psk8_last'*"

// The 8PSK cancellation context waits for the 8PSK front end, which takes it
lint_off -rule PINCONNECTEMPTY -file "*rtl/srg_eq.v" -match "*m_context8*"

// The states that only QPSK uses take the value of their pick, not its one-hot select
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_acs_fwd.v" -match "*'order'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/srg_acs_bwd.v" -match "*'order'*"
