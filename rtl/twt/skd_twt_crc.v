// One byte of the reflected CRC-32 of IEEE 802.3.
module skd_twt_crc (
    input  wire [31:0] crc_in,
    input  wire [ 7:0] data,
    output wire [31:0] crc_out
);

  // The framer and the parser apply the initial value and the final
  // inversion.
  localparam [31:0] POLYNOMIAL = 32'hEDB88320;

  function automatic [31:0] crc_byte(input [31:0] crc, input [7:0] byte_value);
    integer bit_index;
    reg [31:0] state;
    begin
      state = crc ^ {24'd0, byte_value};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        state = state[0] ? ((state >> 1) ^ POLYNOMIAL) : (state >> 1);
      end
      crc_byte = state;
    end
  endfunction

  assign crc_out = crc_byte(crc_in, data);

endmodule
