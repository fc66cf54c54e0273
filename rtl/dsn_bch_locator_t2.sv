// Error locator roots of the t = 2 component code in six stages.
// With D = S1^3 + S3 the locator is z^2 + S1 z + D/S1, and z = S1 y turns it into
// y^2 + y = D/S1^3, whose root comes from a table. We form D/S1^3 from logarithms.
// S1 = 0 leaves only the no-error case, and D = 0 the one-error case.
module dsn_bch_locator_t2 #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG_FORMAL,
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
  localparam int unsigned ROOTS = 2;

  typedef logic [FIELD_W-1:0] field_t;

  if (FIELD_W != 5 || CFG.t != ROOTS) begin : g_config_check
    $error("dsn_bch_locator_t2 has tables for GF(2^5) and t = 2 only");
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

  // Stage A: D
  field_t a_s1;
  field_t a_d;

  always_ff @(posedge clk) begin
    if (stage_valid_i[0]) begin
      a_s1 <= syndrome_i[0];
      a_d  <= mul(syndrome_i[0], frobenius(1, syndrome_i[0])) ^ syndrome_i[1];
    end
  end

  // Stage B: logarithms
  field_t b_s1;
  field_t b_log_d;
  field_t b_log_s1;
  logic   b_d_zero;
  logic   b_s1_zero;

  always_ff @(posedge clk) begin
    if (stage_valid_i[1]) begin
      b_s1      <= a_s1;
      b_log_d   <= log_of(a_d);
      b_log_s1  <= log_of(a_s1);
      b_d_zero  <= (a_d == '0);
      b_s1_zero <= (a_s1 == '0);
    end
  end

  // Stage C: exponent of D/S1^3
  field_t c_log_c;
  field_t c_log_c_q;
  field_t c_s1;
  logic   c_d_zero;
  logic   c_s1_zero;

  always_comb begin
    c_log_c = add_exp(b_log_d, negate_exp(add_exp(rotate_exp(b_log_s1, 1), b_log_s1)));
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[2]) begin
      c_log_c_q <= c_log_c;
      c_s1      <= b_s1;
      c_d_zero  <= b_d_zero;
      c_s1_zero <= b_s1_zero;
    end
  end

  // Stage D: back to a field element
  field_t d_c;
  field_t d_s1;
  logic   d_d_zero;
  logic   d_s1_zero;

  always_ff @(posedge clk) begin
    if (stage_valid_i[3]) begin
      d_c       <= antilog(c_log_c_q);
      d_s1      <= c_s1;
      d_d_zero  <= c_d_zero;
      d_s1_zero <= c_s1_zero;
    end
  end

  // Stage E: root of y^2 + y = c
  field_t e_y;
  logic   e_quad_ok;
  field_t e_s1;
  logic   e_d_zero;
  logic   e_s1_zero;

  always_ff @(posedge clk) begin
    if (stage_valid_i[4]) begin
      e_y       <= dsn_gf_tables_pkg::GF5_QUAD_ROOT[d_c];
      e_quad_ok <= dsn_gf_tables_pkg::GF5_QUAD_VALID[d_c];
      e_s1      <= d_s1;
      e_d_zero  <= d_d_zero;
      e_s1_zero <= d_s1_zero;
    end
  end

  // Stage F: z = S1 y and case select
  field_t f_z;
  field_t [ROOTS-1:0] f_root;
  logic f_ok;

  always_comb begin
    f_z = mul(e_s1, e_y);
    if (e_s1_zero) begin
      // Here D = S3
      f_ok   = e_d_zero;
      f_root = '0;
    end else if (e_d_zero) begin
      f_ok      = 1'b1;
      f_root[0] = e_s1;
      f_root[1] = '0;
    end else begin
      f_ok      = e_quad_ok;
      f_root[0] = f_z;
      f_root[1] = f_z ^ e_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[5]) begin
      locator_ok_o <= f_ok;
      root_o       <= f_root;
    end
  end

endmodule
