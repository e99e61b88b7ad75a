typedef logic signed [191:0] wide_t;

localparam logic [1:0] REF_IN_WINDOW = 2'd0;
localparam logic [1:0] REF_LATE = 2'd1;
localparam logic [1:0] REF_OUT_OF_WINDOW = 2'd2;

function automatic wide_t ref_floor_div(input wide_t a, input wide_t b);
  wide_t q;
  q = a / b;
  if ((a % b) != 0 && a < 0) q = q - 1;
  return q;
endfunction

function automatic wide_t ref_ceil_div(input wide_t a, input wide_t b);
  wide_t q;
  q = a / b;
  if ((a % b) != 0 && a > 0) q = q + 1;
  return q;
endfunction

function automatic wide_t ref_unsigned(input logic [127:0] value);
  return wide_t'({64'd0, value});
endfunction

function automatic wide_t ref_signed64(input logic [63:0] value);
  return wide_t'({{128{value[63]}}, value});
endfunction

// Start of frame n: Rint and Rrem
function automatic void ref_frame_time(input logic [31:0] n, input logic [31:0] f0,
                                       input logic [15:0] fl, input logic [23:0] num,
                                       input logic [23:0] den, input logic [63:0] a0,
                                       output logic [63:0] rint, output logic [23:0] rrem);
  logic [31:0] d;
  wide_t p;
  wide_t q;
  d = n - f0;
  p = ref_unsigned(d) * ref_unsigned(fl) * ref_unsigned(den);
  q = p / ref_unsigned(num);
  rint = a0 + q[63:0];
  p = p % ref_unsigned(num);
  rrem = p[23:0];
endfunction

// Word of arrival w = ceil((D * NUM - Rrem) / DEN) for a signed 64-bit D
function automatic wide_t ref_arrival_word(input logic [63:0] distance, input logic [23:0] rrem,
                                           input logic [23:0] num, input logic [23:0] den);
  wide_t x;
  x = ref_signed64(distance) * ref_unsigned(num) - ref_unsigned(rrem);
  return ref_ceil_div(x, ref_unsigned(den));
endfunction

// Conversion of one advance report accepted while frame n is current
function automatic void ref_convert(
    input logic [63:0] arrival, input logic [63:0] rint, input logic [23:0] rrem,
    input logic [31:0] n, input logic [15:0] fl, input logic [23:0] num, input logic [23:0] den,
    input logic [15:0] eqd, input int lookahead, output logic [1:0] klass,
    output logic [31:0] frame, output logic [15:0] word);
  logic [63:0] distance;
  wide_t d;
  wide_t w;
  wide_t v;
  wide_t k;
  wide_t position;
  distance = arrival - rint;
  d = ref_signed64(distance);
  klass = REF_OUT_OF_WINDOW;
  frame = 32'd0;
  word = 16'd0;
  if (d < -(wide_t'(1) <<< 31) || d >= (wide_t'(1) <<< 31)) return;
  w = ref_arrival_word(distance, rrem, num, den);
  v = w + ref_unsigned(eqd);
  k = ref_floor_div(v, ref_unsigned(fl));
  position = v - k * ref_unsigned(fl);
  if (k >= 2 && k <= lookahead + 1) begin
    klass = REF_IN_WINDOW;
    frame = n + k[31:0];
    word  = position[15:0];
  end else if (k >= -lookahead && k <= 1) begin
    klass = REF_LATE;
    frame = n + 32'd2;
  end
endfunction

// TOD offset, saturated to the signed 32-bit range
function automatic logic [31:0] ref_tod_offset(input logic [63:0] tod, input logic [63:0] rint,
                                               input logic [23:0] rrem, input logic [23:0] num,
                                               input logic [23:0] den);
  wide_t w;
  w = ref_arrival_word(tod - rint, rrem, num, den);
  if (w > wide_t'(32'h7FFF_FFFF)) return 32'h7FFF_FFFF;
  if (w < -(wide_t'(1) <<< 31)) return 32'h8000_0000;
  return w[31:0];
endfunction

function automatic logic [63:0] ref_magnitude(input logic [31:0] offset);
  return offset[31] ? 64'(-$signed({32'hFFFF_FFFF, offset})) : 64'(offset);
endfunction

// Smallest distance D whose word of arrival is at least w
function automatic logic [63:0] ref_distance_for_word(
    input wide_t w, input logic [23:0] rrem, input logic [23:0] num, input logic [23:0] den);
  wide_t d;
  d = ref_floor_div(ref_unsigned(den) * (w - 1) + ref_unsigned(rrem), ref_unsigned(num)) + 1;
  return d[63:0];
endfunction
