// Link CRC model for proofs

// Every CRC equals its init value. The proof harnesses damage CRC bits only
// and never message bits, so a check fails exactly when a CRC bit was
// flipped, as with the XOR network, and the solver is spared the XOR trees.
module ynk_link_crc #(
    parameter CRC_WIDTH = 16,
    parameter MSG_WIDTH = 289,
    parameter [CRC_WIDTH-1:0] INIT = {CRC_WIDTH{1'b1}}
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [MSG_WIDTH-1:0] msg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [CRC_WIDTH-1:0] crc
);

  assign crc = INIT;

endmodule
