// Platform memory macros known to the RAM wrappers and the rule that picks one.
package mo_ram_pkg;

  // Arrays up to this size stay in flip-flops.
  localparam int unsigned FlopMaxBits = 4096;

  // ONE-PORT MACROS
  localparam int unsigned NumSpMacros = 7;
  typedef enum int unsigned {
    SpRam256x256 = 0,
    SpRam256x128 = 1,
    SpRam256x64  = 2,
    SpRam256x32  = 3,
    SpRam256x34  = 4,
    SpRam128x64  = 5,
    SpRam2048x39 = 6
  } sp_macro_e;

  // Macro areas are in units of 0.01 square micrometres, from the LEF sizes.
  localparam int unsigned SpWidth[NumSpMacros] = '{256, 128, 64, 32, 34, 64, 39};
  localparam int unsigned SpDepth[NumSpMacros] = '{256, 256, 256, 256, 256, 128, 2048};
  localparam int unsigned SpArea[NumSpMacros] = '{
      279300,
      140448,
      70224,
      35112,
      37506,
      36115,
      338698
  };

  // TWO-PORT MACROS
  localparam int unsigned NumTpMacros = 3;
  typedef enum int unsigned {
    TpRegfile128x64 = 0,
    TpRegfile64x64  = 1,
    TpRegfile32x46  = 2
  } tp_macro_e;

  localparam int unsigned TpWidth[NumTpMacros] = '{64, 64, 46};
  localparam int unsigned TpDepth[NumTpMacros] = '{128, 64, 32};
  localparam int unsigned TpArea[NumTpMacros] = '{28090, 23408, 10214};

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Smallest total macro area wins, and fewer instances break a tie.
  function automatic int unsigned pick_sp(int unsigned width, int unsigned depth);
    longint unsigned best_area = 64'hffff_ffff_ffff_ffff;
    int unsigned     best_count = 32'hffff_ffff;
    int unsigned     best = 0;
    for (int unsigned i = 0; i < NumSpMacros; i++) begin
      int unsigned     count = ceil_div(width, SpWidth[i]) * ceil_div(depth, SpDepth[i]);
      longint unsigned area = 64'(count) * 64'(SpArea[i]);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best_area  = area;
        best_count = count;
        best       = i;
      end
    end
    return best;
  endfunction

  function automatic int unsigned pick_tp(int unsigned width, int unsigned depth);
    longint unsigned best_area = 64'hffff_ffff_ffff_ffff;
    int unsigned     best_count = 32'hffff_ffff;
    int unsigned     best = 0;
    for (int unsigned i = 0; i < NumTpMacros; i++) begin
      int unsigned     count = ceil_div(width, TpWidth[i]) * ceil_div(depth, TpDepth[i]);
      longint unsigned area = 64'(count) * 64'(TpArea[i]);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best_area  = area;
        best_count = count;
        best       = i;
      end
    end
    return best;
  endfunction

endpackage
