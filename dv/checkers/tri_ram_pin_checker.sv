// Input pins of a RAM macro change only at a rising edge of its clock.

module tri_ram_pin_checker #(
    parameter int PINS_W = 1
) (
    input logic              clk,
    input logic [PINS_W-1:0] pins
);

  realtime edge_time = 0.0;

  always @(posedge clk) edge_time = $realtime;

  // A change between edges lands in the setup window of some edge on silicon, so the macro can
  // take any mix of the old and new values.
  always @(pins) begin
    a_pins_on_edge :
    assert ($realtime == edge_time)
    else $error("%m: RAM pins changed at %0t, last rising edge at %0t", $realtime, edge_time);
  end

endmodule

// BANK RAM
bind tri_sram_2048x39 tri_ram_pin_checker #(
    .PINS_W(1 + 1 + 12 + 39)
) u_pin_checker (
    .clk (clk),
    .pins({ce, we, addr, wdata})
);

// INSTRUCTION CACHE DATA RAM
bind tri_sram_256x256 tri_ram_pin_checker #(
    .PINS_W(1 + 1 + 8 + 256)
) u_pin_checker (
    .clk (clk),
    .pins({ce_in, we_in, addr_in, wd_in})
);

// DMA STAGING REGISTER FILE
bind tri_rf_64x64 tri_ram_pin_checker #(
    .PINS_W(1 + 6 + 64 + 1 + 6)
) u_pin_checker (
    .clk (clk),
    .pins({write_enable, write_addr, write_data, read_enable, read_addr})
);
