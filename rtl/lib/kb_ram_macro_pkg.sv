package kb_ram_macro_pkg;

  // arrays up to this size are built from flops, unless an instance asks for less
  localparam int unsigned FlopBitsMax = 4096;

  // placement halo, straps and pin access, charged per macro instance in um^2
  localparam int unsigned InstanceCost = 500;

  typedef enum logic [3:0] {
    MacroNone,
    MacroRam256x128,
    MacroRam256x64,
    MacroRam7_256x256,
    MacroRam7_64x256,
    MacroRam7_128x64,
    MacroRam7_256x32,
    MacroRam7_2048x39,
    MacroRam512x8,
    MacroRegfile64x64,
    MacroRegfile32x46
  } macro_e;

  localparam int unsigned NumSinglePort = 8;
  localparam int unsigned NumTwoPort = 2;

  localparam macro_e SinglePortMacros[NumSinglePort] = '{
      MacroRam256x128,
      MacroRam7_256x256,
      MacroRam7_64x256,
      MacroRam256x64,
      MacroRam7_128x64,
      MacroRam7_256x32,
      MacroRam7_2048x39,
      MacroRam512x8
  };

  // fakeregfile_128x64 is not offered: its M4 supply stripes end closer to its pins than the M4
  // spacing rule allows, so the router cannot connect it without violations
  localparam macro_e TwoPortMacros[NumTwoPort] = '{MacroRegfile64x64, MacroRegfile32x46};

  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      MacroRam256x128:   return 256;
      MacroRam256x64:    return 256;
      MacroRam7_256x256: return 256;
      MacroRam7_64x256:  return 64;
      MacroRam7_128x64:  return 128;
      MacroRam7_256x32:  return 256;
      MacroRam7_2048x39: return 2048;
      MacroRam512x8:     return 512;
      MacroRegfile64x64: return 64;
      MacroRegfile32x46: return 32;
      default:           return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      MacroRam256x128:   return 128;
      MacroRam256x64:    return 64;
      MacroRam7_256x256: return 256;
      MacroRam7_64x256:  return 256;
      MacroRam7_128x64:  return 64;
      MacroRam7_256x32:  return 32;
      MacroRam7_2048x39: return 39;
      MacroRam512x8:     return 8;
      MacroRegfile64x64: return 64;
      MacroRegfile32x46: return 46;
      default:           return 1;
    endcase
  endfunction

  // cell area from the slow-corner Liberty, rounded to um^2
  function automatic int unsigned macro_area(macro_e macro);
    case (macro)
      MacroRam256x128:   return 1376;
      MacroRam256x64:    return 688;
      MacroRam7_256x256: return 2752;
      MacroRam7_64x256:  return 1517;
      MacroRam7_128x64:  return 344;
      MacroRam7_256x32:  return 344;
      MacroRam7_2048x39: return 3354;
      MacroRam512x8:     return 172;
      MacroRegfile64x64: return 229;
      MacroRegfile32x46: return 82;
      default:           return 0;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int unsigned macro_count(macro_e macro, int unsigned depth,
                                              int unsigned width);
    return ceil_div(depth, macro_depth(macro)) * ceil_div(width, macro_width(macro));
  endfunction

  function automatic int unsigned macro_cost(macro_e macro, int unsigned depth, int unsigned width);
    return macro_count(macro, depth, width) * (macro_area(macro) + InstanceCost);
  endfunction

  function automatic macro_e choose_single_port(int unsigned depth, int unsigned width,
                                                int unsigned flop_bits);
    macro_e best;
    best = MacroNone;
    if (depth * width > flop_bits) begin
      for (int unsigned i = 0; i < NumSinglePort; i++) begin
        if (best == MacroNone || macro_cost(
                SinglePortMacros[i], depth, width
            ) < macro_cost(
                best, depth, width
            )) begin
          best = SinglePortMacros[i];
        end
      end
    end
    return best;
  endfunction

  function automatic macro_e choose_two_port(int unsigned depth, int unsigned width,
                                             int unsigned flop_bits);
    macro_e best;
    best = MacroNone;
    if (depth * width > flop_bits) begin
      for (int unsigned i = 0; i < NumTwoPort; i++) begin
        if (best == MacroNone || macro_cost(
                TwoPortMacros[i], depth, width
            ) < macro_cost(
                best, depth, width
            )) begin
          best = TwoPortMacros[i];
        end
      end
    end
    return best;
  endfunction

endpackage
