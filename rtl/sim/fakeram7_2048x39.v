// Behavioral model of the fakeram7_2048x39 single-port macro.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  localparam WORDS = 2048;

  reg     [38:0] mem[0:WORDS-1];
  integer        i;

  // RANDOM WORD
  // The upper random bits are folded in so that every bit drawn is used.
  function [38:0] random_word;
    input [10:0] salt;
    reg [63:0] noise;
    begin
      noise = {$urandom, $urandom};
      random_word = noise[38:0] ^ {14'd0, noise[63:39]} ^ {28'd0, salt};
    end
  endfunction

  // The macro powers up with unknown contents, so every word starts random.
  initial begin
    for (i = 0; i < WORDS; i = i + 1) begin
      mem[i] = random_word(i[10:0]);
    end
    rd_out = random_word(11'd0);
  end

  // Read data is only defined after a read, so a write leaves garbage on the output.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= random_word(addr_in);
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
