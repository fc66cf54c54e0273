// Error locator roots of the t = 3 component code, in six stages.
// With D = S1^3 + S3 and E = S1^5 + S5, Peterson's locator z^3 + S1 z^2 + s2 z + s3 becomes
// w^3 + (E/D) w + D under z = w + S1, and w = sqrt(E/D) u turns that into u^3 + u + r with
// r = D^(5/2) / E^(3/2), whose roots come from a table. We do the divisions as sums of logarithms.
// A zero root marks two errors, D = 0 one error or none, and E = 0 leaves w^3 = D for another
// table.
module dsn_bch_locator_t3 #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    localparam int unsigned STAGES = 6
) (
    input  logic                                    clk,
    input  logic [STAGES-1:0]                       stage_valid_i,
    input  logic [ CFG.t-1:0][CFG.field_degree-1:0] syndrome_i,
    output logic                                    locator_ok_o,
    output logic [ CFG.t-1:0][CFG.field_degree-1:0] root_o
);

  import dsn_bch_gf_pkg::*;

  localparam int unsigned FIELD_W = CFG.field_degree;
  localparam int unsigned ROOTS = 3;
  localparam int unsigned CUBE_ROOT_EXPONENT = ((1 << FIELD_W) - 1) / 3;

  typedef logic [FIELD_W-1:0] field_t;

  if (FIELD_W != 10 || CFG.t != ROOTS) begin : g_config_check
    $error("dsn_bch_locator_t3 has tables for GF(2^10) and t = 3 only");
  end

  function automatic field_t mul(field_t a, field_t b);
    return field_t'(gf_mul(FIELD_W, gf_t'(a), gf_t'(b)));
  endfunction

  function automatic field_t frobenius(int unsigned power, field_t a);
    return field_t'(gf_frobenius(FIELD_W, power, gf_t'(a)));
  endfunction

  function automatic field_t log_of(field_t a);
    return field_t'(gf_log(FIELD_W, gf_t'(a)));
  endfunction

  function automatic field_t antilog(field_t exponent);
    return field_t'(gf_antilog(FIELD_W, gf_t'(exponent)));
  endfunction

  function automatic field_t add_exp(field_t a, field_t b);
    return field_t'(exp_add(FIELD_W, gf_t'(a), gf_t'(b)));
  endfunction

  function automatic field_t negate_exp(field_t a);
    return field_t'(exp_negate(FIELD_W, gf_t'(a)));
  endfunction

  function automatic field_t rotate_exp(field_t a, int unsigned amount);
    return field_t'(exp_rotate(FIELD_W, gf_t'(a), amount));
  endfunction

  // Cube root of unity
  localparam field_t OMEGA = field_t'(gf_antilog(FIELD_W, gf_t'(CUBE_ROOT_EXPONENT)));

  // Stage A: D and E
  field_t a_s1;
  field_t a_d;
  field_t a_e;

  always_ff @(posedge clk) begin
    if (stage_valid_i[0]) begin
      a_s1 <= syndrome_i[0];
      a_d  <= mul(syndrome_i[0], frobenius(1, syndrome_i[0])) ^ syndrome_i[1];
      a_e  <= mul(syndrome_i[0], frobenius(2, syndrome_i[0])) ^ syndrome_i[2];
    end
  end

  // Stage B: logarithms and cube root
  field_t b_s1;
  field_t b_log_d;
  field_t b_log_e;
  field_t b_cube_root;
  logic   b_cube_ok;
  logic   b_d_zero;
  logic   b_e_zero;

  always_ff @(posedge clk) begin
    if (stage_valid_i[1]) begin
      b_s1        <= a_s1;
      b_log_d     <= log_of(a_d);
      b_log_e     <= log_of(a_e);
      b_cube_root <= dsn_gf_tables_pkg::GF10_CUBE_ROOT[a_d];
      b_cube_ok   <= dsn_gf_tables_pkg::GF10_CUBE_VALID[a_d];
      b_d_zero    <= (a_d == '0);
      b_e_zero    <= (a_e == '0);
    end
  end

  // Stage C: exponents of r and sqrt(E/D), roots when E = 0
  field_t c_five_log_d;
  field_t c_three_log_e;
  field_t c_log_r;
  field_t c_log_sqrt_p;
  field_t c_cube_scaled;
  field_t c_s1;
  field_t c_log_r_q;
  field_t c_log_sqrt_p_q;
  field_t [ROOTS-1:0] c_cube_z;
  logic c_cube_ok;
  logic c_d_zero;
  logic c_e_zero;

  always_comb begin
    c_five_log_d  = add_exp(rotate_exp(b_log_d, 2), b_log_d);
    c_three_log_e = add_exp(rotate_exp(b_log_e, 1), b_log_e);
    c_log_r       = rotate_exp(add_exp(c_five_log_d, negate_exp(c_three_log_e)), FIELD_W - 1);
    c_log_sqrt_p  = rotate_exp(add_exp(b_log_e, negate_exp(b_log_d)), FIELD_W - 1);
    c_cube_scaled = mul(b_cube_root, OMEGA);
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[2]) begin
      c_s1           <= b_s1;
      c_log_r_q      <= c_log_r;
      c_log_sqrt_p_q <= c_log_sqrt_p;
      c_cube_z[0]    <= b_cube_root ^ b_s1;
      c_cube_z[1]    <= c_cube_scaled ^ b_s1;
      c_cube_z[2]    <= b_cube_root ^ c_cube_scaled ^ b_s1;
      c_cube_ok      <= b_cube_ok;
      c_d_zero       <= b_d_zero;
      c_e_zero       <= b_e_zero;
    end
  end

  // Stage D: back to field elements
  field_t d_s1;
  field_t d_r;
  field_t d_sqrt_p;
  field_t [ROOTS-1:0] d_cube_z;
  logic d_cube_ok;
  logic d_d_zero;
  logic d_e_zero;

  always_ff @(posedge clk) begin
    if (stage_valid_i[3]) begin
      d_s1      <= c_s1;
      d_r       <= antilog(c_log_r_q);
      d_sqrt_p  <= antilog(c_log_sqrt_p_q);
      d_cube_z  <= c_cube_z;
      d_cube_ok <= c_cube_ok;
      d_d_zero  <= c_d_zero;
      d_e_zero  <= c_e_zero;
    end
  end

  // Stage E: roots of u^3 + u + r
  field_t e_s1;
  field_t e_sqrt_p;
  field_t e_u1;
  field_t e_u2;
  logic e_cubic_ok;
  field_t [ROOTS-1:0] e_cube_z;
  logic e_cube_ok;
  logic e_d_zero;
  logic e_e_zero;

  always_ff @(posedge clk) begin
    if (stage_valid_i[4]) begin
      e_s1       <= d_s1;
      e_sqrt_p   <= d_sqrt_p;
      e_u1       <= dsn_gf_tables_pkg::GF10_CUBIC_ROOT1[d_r];
      e_u2       <= dsn_gf_tables_pkg::GF10_CUBIC_ROOT2[d_r];
      e_cubic_ok <= dsn_gf_tables_pkg::GF10_CUBIC_VALID[d_r];
      e_cube_z   <= d_cube_z;
      e_cube_ok  <= d_cube_ok;
      e_d_zero   <= d_d_zero;
      e_e_zero   <= d_e_zero;
    end
  end

  // Stage F: z = sqrt(p) u + S1 and case select
  field_t f_w1;
  field_t f_w2;
  field_t [ROOTS-1:0] f_root;
  logic f_ok;

  always_comb begin
    f_w1 = mul(e_sqrt_p, e_u1);
    f_w2 = mul(e_sqrt_p, e_u2);
    if (e_d_zero) begin
      f_ok      = e_e_zero;
      f_root[0] = e_s1;
      f_root[1] = '0;
      f_root[2] = '0;
    end else if (e_e_zero) begin
      f_ok   = e_cube_ok;
      f_root = e_cube_z;
    end else begin
      f_ok      = e_cubic_ok;
      f_root[0] = f_w1 ^ e_s1;
      f_root[1] = f_w2 ^ e_s1;
      f_root[2] = f_w1 ^ f_w2 ^ e_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[5]) begin
      locator_ok_o <= f_ok;
      root_o       <= f_root;
    end
  end

endmodule
