// Galois-field helpers of the component decoder
package dsn_bch_gf_pkg;

  // Elements of every supported field fit here, low bits first
  localparam int unsigned GF_MAX_W = 10;
  typedef logic [GF_MAX_W-1:0] gf_t;

  function automatic gf_t gf_mask(int unsigned degree);
    return gf_t'((1 << degree) - 1);
  endfunction

  function automatic gf_t gf_poly(int unsigned degree);
    return (degree == 10) ? dsn_gf_tables_pkg::GF10_POLY : gf_t'(dsn_gf_tables_pkg::GF5_POLY);
  endfunction

  // Multiply by alpha
  function automatic gf_t gf_xtime(int unsigned degree, gf_t a);
    gf_t shifted;
    shifted = (a << 1) & gf_mask(degree);
    if (a[degree-1]) begin
      shifted ^= gf_poly(degree);
    end
    return shifted;
  endfunction

  // Product as a sum of shifted copies of a
  function automatic gf_t gf_mul(int unsigned degree, gf_t a, gf_t b);
    gf_t product;
    gf_t addend;
    product = '0;
    addend  = a & gf_mask(degree);
    for (int unsigned i = 0; i < GF_MAX_W; i++) begin
      if (i < degree) begin
        if (b[i]) begin
          product ^= addend;
        end
        addend = gf_xtime(degree, addend);
      end
    end
    return product;
  endfunction

  function automatic gf_t gf_log(int unsigned degree, gf_t a);
    if (degree == 10) begin
      return dsn_gf_tables_pkg::GF10_LOG[a];
    end
    return gf_t'(dsn_gf_tables_pkg::GF5_LOG[a[4:0]]);
  endfunction

  function automatic gf_t gf_antilog(int unsigned degree, gf_t exponent);
    if (degree == 10) begin
      return dsn_gf_tables_pkg::GF10_ALOG[exponent];
    end
    return gf_t'(dsn_gf_tables_pkg::GF5_ALOG[exponent[4:0]]);
  endfunction

  // Exponent arithmetic modulo 2^m - 1 (one's complement, all ones is zero)
  function automatic gf_t exp_rotate(int unsigned degree, gf_t exponent, int unsigned amount);
    gf_t rotated;
    rotated = exponent & gf_mask(degree);
    for (int unsigned i = 0; i < GF_MAX_W; i++) begin
      if (i < amount) begin
        rotated = ((rotated << 1) | gf_t'(rotated[degree-1])) & gf_mask(degree);
      end
    end
    return rotated;
  endfunction

  function automatic gf_t exp_add(int unsigned degree, gf_t a, gf_t b);
    logic [GF_MAX_W:0] sum;
    sum = {1'b0, a & gf_mask(degree)} + {1'b0, b & gf_mask(degree)};
    return (gf_t'(sum) & gf_mask(degree)) + gf_t'(sum[degree]);
  endfunction

  function automatic gf_t exp_negate(int unsigned degree, gf_t a);
    return ~a & gf_mask(degree);
  endfunction

  // a^(2^power), a linear map, so it costs only XORs
  function automatic gf_t gf_frobenius(int unsigned degree, int unsigned power, gf_t a);
    gf_t result;
    result = '0;
    for (int unsigned i = 0; i < GF_MAX_W; i++) begin
      if (i < degree && a[i]) begin
        result ^= gf_antilog(degree, exp_rotate(degree, gf_t'(i), power));
      end
    end
    return result;
  endfunction

endpackage
