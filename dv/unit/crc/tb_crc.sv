// bf_crc32_d64 against frames and CRCs from Python's zlib (written by gen.py)
module tb_crc;

  localparam string TestName = "crc";
  localparam int MaxWords = 200000;

  logic [103:0] words[MaxWords];
  logic [31:0] counts[2];

  logic [31:0] crc_in;
  logic [63:0] data;
  logic [3:0] nbytes;
  logic [31:0] crc_out;

  bf_crc32_d64 u_crc (
      .crc_in (crc_in),
      .data   (data),
      .nbytes (nbytes),
      .crc_out(crc_out)
  );

  `include "bf_unit_tb.svh"

  // Time-based watchdog, as there is no clock
  initial begin
    #1000000;
    fail("watchdog");
  end

  initial begin
    int word_count;
    int frame_count;
    int frames_checked;
    int last_lengths[9];
    logic [31:0] running;

    $readmemh("crc_count.hex", counts);
    word_count  = int'(counts[0]);
    frame_count = int'(counts[1]);
    if (word_count == 0 || word_count > MaxWords || frame_count == 0) begin
      fail($sformatf("bad vector count %0d words, %0d frames", word_count, frame_count));
    end
    $readmemh("crc_words.hex", words, 0, word_count - 1);

    frames_checked = 0;
    for (int i = 0; i < 9; i++) last_lengths[i] = 0;
    running = 32'hFFFF_FFFF;
    for (int i = 0; i < word_count; i++) begin
      crc_in = running;
      nbytes = words[i][99:96];
      data   = words[i][95:32];
      #1;
      running = crc_out;
      if (words[i][103]) begin
        // The FCS is the complement of the running register
        if (~crc_out !== words[i][31:0]) begin
          fail($sformatf("frame %0d: CRC %h, zlib %h", frames_checked, ~crc_out, words[i][31:0]));
        end
        last_lengths[nbytes]++;
        frames_checked++;
        running = 32'hFFFF_FFFF;
      end
    end

    if (frames_checked != frame_count)
      fail($sformatf("checked %0d of %0d frames", frames_checked, frame_count));
    for (int n = 1; n <= 8; n++) begin
      if (last_lengths[n] == 0) fail($sformatf("no frame ends with %0d bytes in its last word", n));
    end
    $display("crc: %0d frames, %0d words checked against zlib", frames_checked, word_count);
    pass();
  end

endmodule
