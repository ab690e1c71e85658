// =============================================================================
// tk_enc_pkg.sv : encoder descriptors and lane tables
// =============================================================================
package tk_enc_pkg;

  import tk_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Lookahead vectors of one frame: l * ceil(16 / l) is at most 21 (l = 7)
  localparam int unsigned VEC_SLOTS = 21;
  localparam int unsigned VEC_SLOT_W = 5;
  localparam int unsigned VEC_BUFFERS = 2;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned INFO_W = 11;
  localparam int unsigned REF_W = 3;

  // Coefficient p-1-i of a remainder or vector at index 31-i (top aligned)
  typedef sym_t [MAX_PARITY-1:0] vec_t;
  typedef vec_t [VEC_SLOTS-1:0] vec_bank_t;
  typedef vec_bank_t [VEC_BUFFERS-1:0] vec_buffers_t;

  // ---------------------------------------------------------------------------
  // Frame descriptor, intake to planner
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               header;
    logic               header_ahead;
    profile_t           prof;
    logic [PROF_W-1:0]  profile_id;
    logic               buffer;
    logic [INFO_W-1:0]  info;
    logic [BEATS_W-1:0] beats;
  } enc_desc_t;

  // Profile fields the lookahead vectors depend on
  typedef struct packed {
    logic [MAX_ROWS-1:0][COL_W-1:0] dim;
    logic [COL_W-1:0]               length;
    logic [ROWS_W-1:0]              rows;
  } enc_shape_t;

  // ---------------------------------------------------------------------------
  // Beat plan, planner to datapath
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic                  info;
    logic [ROW_W-1:0]      row;
    logic [LANE_W-1:0]     index;
    logic [LANE_W-1:0]     prefix;
    logic [VEC_SLOT_W-1:0] slot;
    logic [LANE_W-1:0]     parity;
  } enc_lane_t;

  // Lane role before the counts, first planner stage
  typedef struct packed {
    logic                  valid;
    logic                  info;
    logic [ROW_W-1:0]      row;
    logic [LANE_W-1:0]     index;
    logic [VEC_SLOT_W-1:0] slot_base;
  } enc_role_t;

  typedef struct packed {
    sym_t [LANES-1:0]                 header_data;
    logic                             header;
    logic                             header_first;
    logic                             header_ahead;
    enc_lane_t [LANES-1:0]            lanes;
    logic [MAX_ROWS-1:0][COUNT_W-1:0] row_info;
    logic [MAX_ROWS-1:0][COUNT_W-1:0] row_parity;
    logic [COUNT_W-1:0]               info_count;
    logic [INFO_W-1:0]                info_total;
    logic [PROF_W-1:0]                profile_id;
    logic                             buffer;
    logic                             first;
    logic                             last;
  } enc_plan_t;

  // ---------------------------------------------------------------------------
  // Header code
  // ---------------------------------------------------------------------------
  // The header is one row of length 32 and dimension 8 whose generator is the
  // product of (x - alpha^j) for j = 8 to 31. Information symbol u_i is the
  // coefficient of x^(31-i), so its share of the parity is x^(31-i) mod g.
  localparam int unsigned HDR_FIRST_ROOT = MAX_PARITY - HDR_PARITY;

  typedef sym_t [HDR_INFO-1:0] hdr_info_t;
  typedef sym_t [HDR_PARITY-1:0] hdr_parity_t;
  typedef hdr_parity_t [HDR_INFO-1:0] hdr_matrix_t;

  function automatic hdr_matrix_t build_header_matrix();
    sym_t [HDR_PARITY:0] generator;
    hdr_parity_t         remainder;
    hdr_matrix_t         matrix;
    sym_t                root;
    sym_t                top;

    // Generator, leading coefficient at index HDR_PARITY
    generator    = '0;
    generator[0] = 8'h01;
    for (int j = HDR_FIRST_ROOT; j < HDR_FIRST_ROOT + HDR_PARITY; j++) begin
      root = tk_gf_pkg::gf_alpha_pow(8'(j));
      for (int k = HDR_PARITY; k > 0; k--) begin
        generator[k] = generator[k-1] ^ tk_gf_pkg::gf_mul(root, generator[k]);
      end
      generator[0] = tk_gf_pkg::gf_mul(root, generator[0]);
    end

    // x^24 mod g first, then one power of x per information symbol
    remainder = generator[HDR_PARITY-1:0];
    for (int i = HDR_INFO - 1; i >= 0; i--) begin
      matrix[i] = remainder;
      top       = remainder[HDR_PARITY-1];
      remainder = hdr_parity_t'(remainder << SYM_W);
      for (int k = 0; k < HDR_PARITY; k++) begin
        remainder[k] = remainder[k] ^ tk_gf_pkg::gf_mul(top, generator[k]);
      end
    end
    return matrix;
  endfunction

  localparam hdr_matrix_t HDR_MATRIX = build_header_matrix();

  // Parity coefficients 23 to 0 of a header, a fixed linear map of u
  function automatic hdr_parity_t header_parity(input hdr_info_t info);
    hdr_parity_t parity;
    parity = '0;
    for (int j = 0; j < HDR_PARITY; j++) begin
      for (int i = 0; i < HDR_INFO; i++) begin
        parity[j] = parity[j] ^ tk_gf_pkg::gf_mul(info[i], HDR_MATRIX[i][j]);
      end
    end
    return parity;
  endfunction

  // ---------------------------------------------------------------------------
  // Small quotients, built at elaboration
  // ---------------------------------------------------------------------------
  // Entry {l-1, v}: quotient of v / l in bits 7:3, remainder in bits 2:0
  typedef logic [7:0] divmod_table_t[256];

  function automatic divmod_table_t build_divmod();
    divmod_table_t table_out;
    int quotient;
    int remainder;
    for (int l = 1; l <= 8; l++) begin
      for (int v = 0; v < 32; v++) begin
        quotient  = 0;
        remainder = v;
        while (remainder >= l) begin
          remainder = remainder - l;
          quotient  = quotient + 1;
        end
        table_out[(l-1)*32+v] = {5'(quotient), 3'(remainder)};
      end
    end
    return table_out;
  endfunction

  localparam divmod_table_t DIVMOD = build_divmod();

  function automatic logic [4:0] div_rows(input logic [ROWS_W-1:0] rows, input logic [4:0] v);
    return DIVMOD[{3'(rows-1'b1), v}][7:3];
  endfunction

  function automatic logic [2:0] mod_rows(input logic [ROWS_W-1:0] rows, input logic [4:0] v);
    return DIVMOD[{3'(rows-1'b1), v}][2:0];
  endfunction

  // Lookahead depth ceil(16 / l), the most lanes a row takes in one beat
  function automatic logic [COUNT_W-1:0] row_depth(input logic [ROWS_W-1:0] rows);
    return COUNT_W'(div_rows(rows, 5'd15)) + 1'b1;
  endfunction

  // Clocks the lookahead unit spends on one row: the first writes x^p to
  // x^(p+2) mod g, every later one two more
  function automatic logic [COUNT_W-1:0] row_clocks(input logic [COUNT_W-1:0] depth);
    return COUNT_W'((depth - COUNT_W'(2)) >> 1) + 1'b1;
  endfunction

  // Ones among the lanes, summed as a balanced tree
  function automatic logic [COUNT_W-1:0] count_lanes(input logic [LANES-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int i = 0; i < 8; i++) begin
      pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    end
    return COUNT_W'(octets[0]) + COUNT_W'(octets[1]);
  endfunction

  // ---------------------------------------------------------------------------
  // Lane candidates
  // ---------------------------------------------------------------------------
  // Lane k meets row r at in-row index i = k / l for some l above r
  function automatic logic [LANES-1:0][MAX_ROWS-1:0][LANES-1:0] build_index_candidates();
    logic [LANES-1:0][MAX_ROWS-1:0][LANES-1:0] table_out;
    table_out = '0;
    for (int k = 0; k < int'(LANES); k++) begin
      for (int l = 1; l <= int'(MAX_ROWS); l++) begin
        for (int r = 0; r < l; r++) begin
          table_out[k][r][k/l] = 1'b1;
        end
      end
    end
    return table_out;
  endfunction

  // Lane k reads parity index e of row r, e up to k / l for some l above r
  function automatic logic [LANES-1:0][MAX_ROWS-1:0][LANES-1:0] build_parity_candidates();
    logic [LANES-1:0][MAX_ROWS-1:0][LANES-1:0] table_out;
    table_out = '0;
    for (int k = 0; k < int'(LANES); k++) begin
      for (int l = 1; l <= int'(MAX_ROWS); l++) begin
        for (int r = 0; r < l; r++) begin
          for (int e = 0; e <= k / l; e++) begin
            table_out[k][r][e] = 1'b1;
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam logic [LANES-1:0][MAX_ROWS-1:0][LANES-1:0] INDEX_CANDIDATES = build_index_candidates();
  localparam logic [LANES-1:0][MAX_ROWS-1:0][LANES-1:0] PARITY_CANDIDATES =
      build_parity_candidates();

endpackage
