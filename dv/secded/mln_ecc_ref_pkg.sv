// ============================================================================
// mln_ecc_ref_pkg.sv : bit-serial SECDED and parity reference
// ============================================================================

package mln_ecc_ref_pkg;

  localparam int unsigned REF_DATA_W = 64;
  localparam int unsigned REF_CHECK_W = 8;
  localparam int unsigned REF_CODE_W = 72;
  localparam int unsigned REF_TAG_W = 27;

  // ==========================================================================
  // H matrix from the code rule
  // ==========================================================================

  // Data columns are the 56 weight-3 bytes in ascending order, then 8'h1F
  // rotated left by 0 to 7. Check column k is the unit vector k.
  function automatic logic [REF_CODE_W-1:0][REF_CHECK_W-1:0] ref_matrix();
    logic [REF_CODE_W-1:0][REF_CHECK_W-1:0] matrix;
    int                                     position;

    position = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        matrix[position] = REF_CHECK_W'(value);
        position++;
      end
    end

    for (int turn = 0; turn < 8; turn++) begin
      matrix[position] = REF_CHECK_W'((16'h001F << turn) | (16'h001F << turn >> 8));
      position++;
    end

    for (int check = 0; check < REF_CHECK_W; check++) begin
      matrix[REF_DATA_W+check] = REF_CHECK_W'(1) << check;
    end

    return matrix;
  endfunction

  localparam logic [REF_CODE_W-1:0][REF_CHECK_W-1:0] REF_H = ref_matrix();

  // ==========================================================================
  // SECDED
  // ==========================================================================

  function automatic logic [REF_CHECK_W-1:0] ref_syndrome(input logic [REF_CODE_W-1:0] code);
    logic [REF_CHECK_W-1:0] syndrome;

    syndrome = '0;
    for (int position = 0; position < REF_CODE_W; position++) begin
      if (code[position]) begin
        syndrome ^= REF_H[position];
      end
    end
    return syndrome;
  endfunction

  // Check bits make the syndrome of the whole codeword zero
  function automatic logic [REF_CODE_W-1:0] ref_encode(input logic [REF_DATA_W-1:0] data);
    return {ref_syndrome({{REF_CHECK_W{1'b0}}, data}), data};
  endfunction

  // Position whose column equals the syndrome, or -1
  function automatic int ref_error_position(input logic [REF_CODE_W-1:0] code);
    logic [REF_CHECK_W-1:0] syndrome;
    int                     found;

    syndrome = ref_syndrome(code);
    found    = -1;
    for (int position = 0; position < REF_CODE_W; position++) begin
      if (syndrome != '0 && REF_H[position] == syndrome) begin
        found = position;
      end
    end
    return found;
  endfunction

  function automatic logic [REF_DATA_W-1:0] ref_correct(input logic [REF_CODE_W-1:0] code);
    logic [REF_CODE_W-1:0] fixed;
    int                    position;

    fixed    = code;
    position = ref_error_position(code);
    if (position >= 0) begin
      fixed[position] = ~fixed[position];
    end
    return fixed[REF_DATA_W-1:0];
  endfunction

  // ==========================================================================
  // Parity
  // ==========================================================================

  function automatic logic ref_tag_parity(input logic [REF_TAG_W-1:0] tag);
    logic parity;

    parity = 1'b0;
    for (int position = 0; position < REF_TAG_W; position++) begin
      parity ^= tag[position];
    end
    return parity;
  endfunction

  function automatic logic ref_entry_error(input logic [REF_TAG_W:0] entry);
    return ref_tag_parity(entry[REF_TAG_W-1:0]) ^ entry[REF_TAG_W];
  endfunction

endpackage
