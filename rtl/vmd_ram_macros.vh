// ============================================================================
// vmd_ram_macros.vh : macro shapes and tiling choice for RAM wrappers
// ============================================================================
// Included inside a wrapper body. The functions read its DEPTH and WIDTH.

// ----------------------------------------------------------------------------
// Mapping threshold
// ----------------------------------------------------------------------------
localparam MAX_FLOP_BITS   = 4096;

`ifdef VMD_USE_MACROS
localparam USE_MACROS      = (DEPTH * WIDTH > MAX_FLOP_BITS);
`else
localparam USE_MACROS      = 0;
`endif

// ----------------------------------------------------------------------------
// Single-port SRAM macros
// ----------------------------------------------------------------------------
localparam MACRO_256X128   = 0;
localparam MACRO_256X256   = 1;
localparam MACRO_256X64    = 2;
localparam MACRO_64X256    = 3;
localparam MACRO_128X64    = 4;
localparam MACRO_2048X39   = 5;
localparam MACRO_256X32    = 6;
localparam MACRO_256X34    = 7;

// ----------------------------------------------------------------------------
// Register file macros, one read and one write port
// ----------------------------------------------------------------------------
localparam REGFILE_128X64  = 8;
localparam REGFILE_64X64   = 9;
localparam REGFILE_32X46   = 10;

// ----------------------------------------------------------------------------
// Shapes
// ----------------------------------------------------------------------------
function integer macro_depth(input integer sel);
  begin
    case (sel)
      MACRO_256X128:  macro_depth = 256;
      MACRO_256X256:  macro_depth = 256;
      MACRO_256X64:   macro_depth = 256;
      MACRO_64X256:   macro_depth = 64;
      MACRO_128X64:   macro_depth = 128;
      MACRO_2048X39:  macro_depth = 2048;
      MACRO_256X32:   macro_depth = 256;
      MACRO_256X34:   macro_depth = 256;
      REGFILE_128X64: macro_depth = 128;
      REGFILE_64X64:  macro_depth = 64;
      default:        macro_depth = 32;
    endcase
  end
endfunction

function integer macro_width(input integer sel);
  begin
    case (sel)
      MACRO_256X128:  macro_width = 128;
      MACRO_256X256:  macro_width = 256;
      MACRO_256X64:   macro_width = 64;
      MACRO_64X256:   macro_width = 256;
      MACRO_128X64:   macro_width = 64;
      MACRO_2048X39:  macro_width = 39;
      MACRO_256X32:   macro_width = 32;
      MACRO_256X34:   macro_width = 34;
      REGFILE_128X64: macro_width = 64;
      REGFILE_64X64:  macro_width = 64;
      default:        macro_width = 46;
    endcase
  end
endfunction

// ----------------------------------------------------------------------------
// Tiling
// ----------------------------------------------------------------------------
// Rows that would leave only a few flop bits over stay in flops.
function integer macro_rows(input integer sel);
  integer full_rows;
  integer spare_rows;
  begin
    full_rows  = DEPTH / macro_depth(sel);
    spare_rows = DEPTH - full_rows * macro_depth(sel);
    if (spare_rows == 0 || (full_rows > 0 && spare_rows * WIDTH <= MAX_FLOP_BITS)) begin
      macro_rows = full_rows;
    end else begin
      macro_rows = full_rows + 1;
    end
  end
endfunction

function integer macro_cols(input integer sel);
  begin
    macro_cols = (WIDTH + macro_width(sel) - 1) / macro_width(sel);
  end
endfunction

// Fewest macros first, then fewest macro bits, over the kinds first to last
function integer best_macro(input integer first, input integer last);
  integer sel;
  integer count;
  integer bits;
  integer best_count;
  integer best_bits;
  begin
    best_macro = first;
    best_count = macro_rows(first) * macro_cols(first);
    best_bits  = best_count * macro_depth(first) * macro_width(first);
    for (sel = first + 1; sel <= last; sel = sel + 1) begin
      count = macro_rows(sel) * macro_cols(sel);
      bits  = count * macro_depth(sel) * macro_width(sel);
      if (count < best_count || (count == best_count && bits < best_bits)) begin
        best_macro = sel;
        best_count = count;
        best_bits  = bits;
      end
    end
  end
endfunction
