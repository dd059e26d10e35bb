// =============================================================================
// etn_ram_backdoor.sv : testbench bit access to the RAM macro models
// =============================================================================

module etn_ram_backdoor #(
    parameter int WORDS     = 16,
    parameter int WIDTH     = 16,
    parameter int ROW_TILES = 1,
    parameter int COL_TILES = 1,
    parameter int MAC_DEPTH = 16,
    parameter int MAC_WIDTH = 16
);

  export "DPI-C" function etn_ram_words;
  export "DPI-C" function etn_ram_width;
  export "DPI-C" function etn_ram_bit;
  export "DPI-C" function etn_ram_flip;

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  // The names below are found in the wrapper that holds this instance. A DPI
  // call cannot index a generate block at run time, so the shapes are listed:
  // one row of one or two macros, which covers every node table. Any other
  // RAM answers -1.
  localparam bit Single = (ROW_TILES == 1 && COL_TILES == 1);
  localparam bit Pair = (ROW_TILES == 1 && COL_TILES == 2);

  if (Single) begin : g_access
    function automatic int access (input int col, input int mac_addr, input int mac_bit,
                                   input bit flip);
      if (col != 0) return -1;
      if (flip) begin
        g_row[0].g_col[0].g_m.u_mac.mem[mac_addr][mac_bit] =
            !g_row[0].g_col[0].g_m.u_mac.mem[mac_addr][mac_bit];
      end
      return int'(g_row[0].g_col[0].g_m.u_mac.mem[mac_addr][mac_bit]);
    endfunction
  end else if (Pair) begin : g_access
    function automatic int access (input int col, input int mac_addr, input int mac_bit,
                                   input bit flip);
      if (col == 0) begin
        if (flip) begin
          g_row[0].g_col[0].g_m.u_mac.mem[mac_addr][mac_bit] =
              !g_row[0].g_col[0].g_m.u_mac.mem[mac_addr][mac_bit];
        end
        return int'(g_row[0].g_col[0].g_m.u_mac.mem[mac_addr][mac_bit]);
      end
      if (col != 1) return -1;
      if (flip) begin
        g_row[0].g_col[1].g_m.u_mac.mem[mac_addr][mac_bit] =
            !g_row[0].g_col[1].g_m.u_mac.mem[mac_addr][mac_bit];
      end
      return int'(g_row[0].g_col[1].g_m.u_mac.mem[mac_addr][mac_bit]);
    endfunction
  end else begin : g_access
    function automatic int access (input int col, input int mac_addr, input int mac_bit,
                                   input bit flip);
      return -1;
    endfunction
  end

  // ---------------------------------------------------------------------------
  // Exported access
  // ---------------------------------------------------------------------------
  function automatic int etn_ram_words();
    return WORDS;
  endfunction

  function automatic int etn_ram_width();
    return WIDTH;
  endfunction

  // Value of one bit, or -1 outside the RAM
  function automatic int etn_ram_bit(input int addr, input int bit_index);
    return locate(addr, bit_index, 1'b0);
  endfunction

  // Inverts one bit and returns its new value, or -1 outside the RAM
  function automatic int etn_ram_flip(input int addr, input int bit_index);
    return locate(addr, bit_index, 1'b1);
  endfunction

  function automatic int locate(input int addr, input int bit_index, input bit flip);
    if (addr < 0 || addr >= WORDS || bit_index < 0 || bit_index >= WIDTH) return -1;
    return g_access.access(bit_index / MAC_WIDTH, addr, bit_index % MAC_WIDTH, flip);
  endfunction

endmodule : etn_ram_backdoor

bind etn_ram_sp etn_ram_backdoor #(
    .WORDS    (WORDS),
    .WIDTH    (WIDTH),
    .ROW_TILES(RowTiles),
    .COL_TILES(ColTiles),
    .MAC_DEPTH(MacDepth),
    .MAC_WIDTH(MacWidth)
) u_backdoor ();

bind etn_ram_1r1w etn_ram_backdoor #(
    .WORDS    (WORDS),
    .WIDTH    (WIDTH),
    .ROW_TILES(RowTiles),
    .COL_TILES(ColTiles),
    .MAC_DEPTH(MacDepth),
    .MAC_WIDTH(MacWidth)
) u_backdoor ();
