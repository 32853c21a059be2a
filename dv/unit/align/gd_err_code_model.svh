// path of the definition that a case took
typedef enum {
  PATH_UNDEFINED,
  PATH_EXACT,
  PATH_OVER,
  PATH_UNDER,
  PATH_CODE
} path_t;

typedef struct {
  logic [15:0] code;
  path_t path;
  bit carry;
  bit high;
  real e;
} expect_t;

function automatic int top_bit(input logic [127:0] value);
  for (int index = 127; index >= 0; index--) begin
    if (value[index]) return index;
  end
  return -1;
endfunction

// the error code written out from its definition, in wide integers with a true divide
function automatic expect_t code_of_sums(input logic [43:0] xx, input logic [43:0] yy,
                                         input logic signed [44:0] re,
                                         input logic signed [44:0] im);
  expect_t result;
  logic signed [127:0] re_wide, im_wide, p, q, d;
  logic [63:0] mp, md, r, quotient, n;
  int lp, ld, e, x;
  bit g;

  result.carry = 1'b0;
  result.high = 1'b0;
  re_wide = re;
  im_wide = im;
  p = $signed({84'd0, xx}) * $signed({84'd0, yy});
  q = re_wide * re_wide + im_wide * im_wide;
  d = p - q;
  result.e = (p == 0) ? 1.0 : real'(d) / real'(p);
  if (xx == 0 || yy == 0 || (re == 0 && im == 0)) begin
    result.code = 16'hffff;
    result.path = PATH_UNDEFINED;
    return result;
  end
  if (d < 0) $fatal(1, "inconsistent sums in the test");
  if (d == 0) begin
    result.code = 16'h0000;
    result.path = PATH_EXACT;
    return result;
  end
  lp = top_bit(p);
  ld = top_bit(d);
  mp = (lp >= 23) ? 64'(p >> (lp - 23)) : 64'(p << (23 - lp));
  md = (ld >= 23) ? 64'(d >> (ld - 23)) : 64'(d << (23 - ld));
  r = (64'd1 << 47) / mp;
  quotient = md * r;
  if (quotient >= (64'd1 << 47)) begin
    result.high = 1'b1;
    e = ld - lp;
    n = quotient >> 36;
    g = quotient[35];
  end else begin
    e = ld - lp - 1;
    n = quotient >> 35;
    g = quotient[34];
  end
  n = n + g;
  if (n == 4096) begin
    n = 2048;
    e = e + 1;
    result.carry = 1'b1;
  end
  x = e + 32;
  if (x > 31) begin
    result.code = 16'hffff;
    result.path = PATH_OVER;
  end else if (x < 0) begin
    result.code = 16'h0000;
    result.path = PATH_UNDER;
  end else begin
    result.code = {x[4:0], n[10:0]};
    result.path = PATH_CODE;
  end
  return result;
endfunction

// halving keeps the value exact, and a real power stopped the coverage build
function automatic real value_of(input logic [15:0] c);
  real value = real'(2048 + c[10:0]);
  repeat (43 - int'(c[15:11])) value = value / 2.0;
  return value;
endfunction

