// =============================================================================
// tk_gf_pkg.sv : GF(2^8) arithmetic for the build-time field
// =============================================================================
`ifndef TK_FIELD_POLY
`define TK_FIELD_POLY 9'h11d
`endif

package tk_gf_pkg;

  import tk_pkg::sym_t;

  // x^8 + x^4 + x^3 + x^2 + 1 by default, alpha = x
  localparam logic [8:0] FIELD_POLY = `TK_FIELD_POLY;

  typedef sym_t sym_table_t[256];

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------
  function automatic sym_t gf_mul(input sym_t a, input sym_t b);
    logic [14:0] product;
    product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        product = product ^ (15'(a) << i);
      end
    end
    for (int i = 14; i >= 8; i--) begin
      if (product[i]) begin
        product = product ^ (15'(FIELD_POLY) << (i - 8));
      end
    end
    return product[7:0];
  endfunction

  // Multiply by alpha
  function automatic sym_t gf_xtime(input sym_t a);
    return gf_mul(a, 8'h02);
  endfunction

  // ---------------------------------------------------------------------------
  // Constant tables, built at elaboration
  // ---------------------------------------------------------------------------
  // ANTILOG[e] = alpha^e for e in 0..254, ANTILOG[255] = 1
  function automatic sym_table_t build_antilog();
    sym_table_t table_out;
    sym_t       value;
    value = 8'h01;
    for (int e = 0; e < 256; e++) begin
      table_out[e] = value;
      value = gf_xtime(value);
    end
    table_out[255] = 8'h01;
    return table_out;
  endfunction

  // LOG[alpha^e] = e, LOG[0] = 0 (never used)
  function automatic sym_table_t build_log();
    sym_table_t table_out;
    sym_t       value;
    value = 8'h01;
    table_out[0] = 8'h00;
    for (int e = 0; e < 255; e++) begin
      table_out[value] = sym_t'(e);
      value = gf_xtime(value);
    end
    return table_out;
  endfunction

  // INVERSE[a] * a = 1, INVERSE[0] = 0
  function automatic sym_table_t build_inverse();
    sym_table_t table_out;
    sym_t       value;
    sym_t       exp_table[256];
    value = 8'h01;
    for (int e = 0; e < 255; e++) begin
      exp_table[e] = value;
      value = gf_xtime(value);
    end
    table_out[0] = 8'h00;
    for (int e = 0; e < 255; e++) begin
      table_out[exp_table[e]] = exp_table[(255 - e) % 255];
    end
    return table_out;
  endfunction

  localparam sym_table_t ANTILOG = build_antilog();
  localparam sym_table_t LOG     = build_log();
  localparam sym_table_t INVERSE = build_inverse();

  // ---------------------------------------------------------------------------
  // Table lookups
  // ---------------------------------------------------------------------------
  function automatic sym_t gf_inv(input sym_t a);
    return INVERSE[a];
  endfunction

  // alpha^e, e taken modulo 255
  function automatic sym_t gf_alpha_pow(input logic [7:0] e);
    return ANTILOG[(e == 8'hff) ? 8'h00 : e];
  endfunction

  function automatic logic [7:0] gf_log(input sym_t a);
    return LOG[a];
  endfunction

endpackage
