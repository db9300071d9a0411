// Link CRC XOR network

module ynk_link_crc #(
    parameter CRC_WIDTH = 16,
    parameter MSG_WIDTH = 289,
    parameter [CRC_WIDTH-1:0] INIT = {CRC_WIDTH{1'b1}}
) (
    input  wire [MSG_WIDTH-1:0] msg,
    output wire [CRC_WIDTH-1:0] crc
);

  // The table path is relative to rtl/include, the include directory of every build
  `include "../link/ynk_link_crc_table.vh"

  localparam CRC16_WIDTH = 16;
  localparam CRC8_WIDTH = 8;

  // Message bits that feed one CRC bit
  function [MSG_WIDTH-1:0] column_mask;
    input integer out_bit;
    integer k;
    begin
      column_mask = {MSG_WIDTH{1'b0}};
      for (k = 0; k < MSG_WIDTH; k = k + 1) begin
        if (CRC_WIDTH == CRC16_WIDTH) begin
          column_mask[k] = CRC16_COLUMNS[CRC16_WIDTH*k+out_bit];
        end else begin
          column_mask[k] = CRC8_COLUMNS[CRC8_WIDTH*k+out_bit];
        end
      end
    end
  endfunction

  // One XOR tree per CRC bit
  // The init value acts as if XORed into the first CRC_WIDTH message bits,
  // so its term comes from the same columns and folds to a constant.
  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < CRC_WIDTH; out_bit = out_bit + 1) begin : g_bit
      localparam [MSG_WIDTH-1:0] MASK = column_mask(out_bit);
      localparam INIT_TERM = ^(MASK[MSG_WIDTH-1-:CRC_WIDTH] & INIT);
      assign crc[out_bit] = ^(msg & MASK) ^ INIT_TERM;
    end
  endgenerate

endmodule
