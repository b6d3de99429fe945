// GF(2^8) constants and elaboration-time arithmetic of the (4,2) code.
package ldr_gf_pkg;
  import ldr_pkg::SymW;
  import ldr_pkg::NumChannels;

  typedef logic [SymW-1:0] sym_t;
  typedef logic [SymW-1:0][SymW-1:0] gf_matrix_t;  // row i selects the input bits of output bit i

  localparam sym_t GfPolyLow = 8'h1D;  // x^8 + x^4 + x^3 + x^2 + 1, x^8 implied
  localparam int unsigned GfOrder = 255;  // multiplicative group order
  localparam int unsigned NumMsgSyms = 2;

  // FIELD ARITHMETIC
  function automatic sym_t gf_xtime(input sym_t a);
    return {a[SymW-2:0], 1'b0} ^ (a[SymW-1] ? GfPolyLow : '0);
  endfunction

  // Elaboration only, logic uses gf_apply.
  function automatic sym_t gf_mul(input sym_t a, input sym_t b);
    sym_t product;
    sym_t term;
    product = '0;
    term = a;
    for (int i = 0; i < SymW; i++) begin
      if (b[i]) begin
        product ^= term;
      end
      term = gf_xtime(term);
    end
    return product;
  endfunction

  // Bit matrix of multiplication by a constant, built at elaboration.
  function automatic gf_matrix_t gf_matrix(input sym_t c);
    gf_matrix_t matrix;
    sym_t column;
    for (int j = 0; j < SymW; j++) begin
      column = gf_mul(sym_t'(1 << j), c);
      for (int i = 0; i < SymW; i++) begin
        matrix[i][j] = column[i];
      end
    end
    return matrix;
  endfunction

  // Constant multiplication in logic: one XOR tree per output bit.
  function automatic sym_t gf_apply(input sym_t a, input gf_matrix_t matrix);
    sym_t product;
    for (int i = 0; i < SymW; i++) begin
      product[i] = ^(a & matrix[i]);
    end
    return product;
  endfunction

  function automatic sym_t gf_alpha_pow(input int unsigned n);
    sym_t value;
    value = 8'h01;
    for (int unsigned i = 0; i < n % GfOrder; i++) begin
      value = gf_xtime(value);
    end
    return value;
  endfunction

  // Elaboration only: a^254 by square and multiply.
  function automatic sym_t gf_inv(input sym_t a);
    sym_t exponent;
    sym_t value;
    sym_t power;
    exponent = sym_t'(GfOrder - 1);
    value = 8'h01;
    power = a;
    for (int i = 0; i < SymW; i++) begin
      if (exponent[i]) begin
        value = gf_mul(value, power);
      end
      power = gf_mul(power, power);
    end
    return value;
  endfunction

  // CODE CONSTANTS
  // Symbol k is the coefficient of x^(3-k), so its locator is alpha^(3-k).
  function automatic sym_t locator(input int unsigned position);
    return gf_alpha_pow(NumChannels - 1 - position);
  endfunction

  // Two erasures at a and b: v_a = S1 * pair_s1(a, b) ^ S2 * pair_s2(a, b).
  function automatic sym_t pair_s2(input int unsigned a, input int unsigned b);
    return gf_inv(gf_mul(locator(a), locator(a) ^ locator(b)));
  endfunction

  function automatic sym_t pair_s1(input int unsigned a, input int unsigned b);
    return gf_mul(locator(b), pair_s2(a, b));
  endfunction

  // Generator coefficient of message symbol p in codeword symbol k.
  function automatic sym_t generator(input int unsigned k, input int unsigned p);
    sym_t x_p;
    int unsigned other_parity;
    if (k < NumMsgSyms) begin
      return (k == p) ? 8'h01 : 8'h00;
    end
    x_p = locator(p);
    other_parity = (k == NumMsgSyms) ? NumMsgSyms + 1 : NumMsgSyms;
    return gf_mul(
        x_p, pair_s1(k, other_parity)
    ) ^ gf_mul(
        gf_mul(x_p, x_p), pair_s2(k, other_parity)
    );
  endfunction

endpackage
