// ============================================================================
// vmd_list_builder_excl.v : exclusion row checks and class match
// ============================================================================

module vmd_list_builder_excl (
    clk,
    advance,
    excl,
    atom_count,
    row_data,
    row_err,
    slot_atom,
    row_cause,
    slot_class
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  localparam ROW_WORDS = EXCL_WORDS;

  input wire clk;
  input wire advance;
  input wire excl;
  input wire [ATOM_CNT_W-1:0] atom_count;

  // Row of the chunk in the first stage
  input wire [BEAT_W-1:0] row_data;
  input wire row_err;
  input wire [NUM_BANKS*ATOM_W-1:0] slot_atom;
  output reg [CAUSE_W-1:0] row_cause;

  // Class of each slot, one stage later
  output reg [NUM_BANKS*CLASS_W-1:0] slot_class;

  // ==========================================================================
  // Row words
  // ==========================================================================

  reg     [ROW_WORDS-1:0] named;
  reg     [ROW_WORDS-1:0] scaled;
  reg     [ROW_WORDS-1:0] bad_class;
  reg     [ROW_WORDS-1:0] bad_partner;
  reg     [  CLASS_W-1:0] word_class;
  reg     [   ATOM_W-1:0] word_partner;
  integer                 w;

  always @(*) begin
    for (w = 0; w < ROW_WORDS; w = w + 1) begin
      word_class     = row_data[w*LIST_WORD_W+LW_CLASS_LSB+:CLASS_W];
      word_partner   = row_data[w*LIST_WORD_W+:ATOM_W];
      named[w]       = (word_class == CLASS_EXCLUDED) || (word_class == CLASS_SCALED14);
      scaled[w]      = (word_class == CLASS_SCALED14);
      bad_class[w]   = (word_class == CLASS_HEADER);
      bad_partner[w] = (word_class != CLASS_NORMAL) && ({1'b0, word_partner} >= atom_count);
    end
  end

  // A beat error ranks first, then a class-3 word, then a partner out of range
  always @(*) begin
    if (row_err) begin
      row_cause = CAUSE_AXI_READ;
    end else if (|bad_class) begin
      row_cause = CAUSE_LIST_FORMAT;
    end else if (|bad_partner) begin
      row_cause = CAUSE_INDEX;
    end else begin
      row_cause = CAUSE_NONE;
    end
  end

  // ==========================================================================
  // Match stage
  // ==========================================================================

  reg     [NUM_BANKS*ROW_WORDS-1:0] match_next;
  reg     [NUM_BANKS*ROW_WORDS-1:0] match_reg;
  reg     [          ROW_WORDS-1:0] scaled_reg;
  integer                           p;

  always @(*) begin
    for (p = 0; p < NUM_BANKS; p = p + 1) begin
      for (w = 0; w < ROW_WORDS; w = w + 1) begin
        match_next[p*ROW_WORDS+w] = excl && named[w] &&
            (row_data[w*LIST_WORD_W+:ATOM_W] == slot_atom[p*ATOM_W+:ATOM_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      match_reg  <= match_next;
      scaled_reg <= scaled;
    end
  end

  // ==========================================================================
  // Lowest matching word
  // ==========================================================================

  reg [ROW_WORDS-1:0] seen;
  reg [ROW_WORDS-1:0] first;

  always @(*) begin
    for (p = 0; p < NUM_BANKS; p = p + 1) begin
      seen[0]  = match_reg[p*ROW_WORDS];
      first[0] = match_reg[p*ROW_WORDS];
      for (w = 1; w < ROW_WORDS; w = w + 1) begin
        first[w] = match_reg[p*ROW_WORDS+w] && !seen[w-1];
        seen[w]  = match_reg[p*ROW_WORDS+w] || seen[w-1];
      end
      if (!seen[ROW_WORDS-1]) begin
        slot_class[p*CLASS_W+:CLASS_W] = CLASS_NORMAL;
      end else if (|(first & scaled_reg)) begin
        slot_class[p*CLASS_W+:CLASS_W] = CLASS_SCALED14;
      end else begin
        slot_class[p*CLASS_W+:CLASS_W] = CLASS_EXCLUDED;
      end
    end
  end

endmodule
