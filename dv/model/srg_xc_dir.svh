// Exchange code directions

`ifndef SRG_XC_DIR_SVH
`define SRG_XC_DIR_SVH

// Directions of the model's exchange code functions, as in srg_model.h
`define SRG_XC_FROM_EQ 0
`define SRG_XC_FROM_DEC 1

`endif
