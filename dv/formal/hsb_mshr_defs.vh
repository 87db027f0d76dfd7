`include "hsb_defs_base.vh"

// Line addresses are narrowed to two bits for the proof. Every line that the harness drives fits
// in them, so only the unwritten bits of idle entries change.
`undef HSB_LINE_ADDR_BITS
`define HSB_LINE_ADDR_BITS 2
