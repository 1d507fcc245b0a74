// Reference functions shared by the unit testbenches
package bf_unit_pkg;

  // Ethernet CRC-32, bit serial, as a check on the parallel RTL
  function automatic logic [31:0] crc32(input byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      for (int b = 0; b < 8; b++) begin
        if (crc[0] ^ bytes[i][b]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

endpackage
