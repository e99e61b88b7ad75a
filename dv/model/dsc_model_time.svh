// FRAME NUMBER ORDER
function automatic bit frame_ge(bit [31:0] a, bit [31:0] b);
  bit [31:0] difference;
  difference = a - b;
  return !difference[31];
endfunction

function automatic bit frame_gt(bit [31:0] a, bit [31:0] b);
  return frame_ge(a, b) && (a != b);
endfunction

function automatic int frame_diff(bit [31:0] a, bit [31:0] b);
  bit [31:0] difference;
  difference = a - b;
  return int'(signed'(difference));
endfunction

// EXACT DIVISION
// Both take a positive divisor and round exactly for a negative dividend,
// which the simulators' truncating division does not.
function automatic longint floor_div(longint a, longint b);
  if (a >= 0) return a / b;
  return -((-a + b - 1) / b);
endfunction

function automatic longint ceil_div(longint a, longint b);
  if (a >= 0) return (a + b - 1) / b;
  return -((-a) / b);
endfunction

function automatic longint min2(longint a, longint b);
  return (a < b) ? a : b;
endfunction

function automatic longint max2(longint a, longint b);
  return (a > b) ? a : b;
endfunction

// START OF A FRAME
function automatic void frame_start_time(
    bit [63:0] anchor_tick, bit [31:0] anchor_frame, bit [15:0] frame_length, bit [23:0] num,
    bit [23:0] den, bit [31:0] frame, output bit [63:0] start_int, output bit [23:0] start_rem);
  bit [ 31:0] distance;
  bit [127:0] product;
  bit [127:0] quotient;
  distance  = frame - anchor_frame;
  product   = 128'(distance) * 128'(frame_length) * 128'(den);
  quotient  = product / 128'(num);
  start_int = anchor_tick + quotient[63:0];
  start_rem = 24'(product % 128'(num));
endfunction

// RADIO TIME TO WORDS
// An advance report's delta is within 32 signed bits, so its product fits a
// longint.
function automatic longint report_words(longint delta, bit [23:0] num, bit [23:0] den,
                                        bit [23:0] start_rem);
  return ceil_div(delta * longint'(num) - longint'(start_rem), longint'(den));
endfunction

// The time of day may be any 64-bit distance away, so its product of up to 88
// bits is formed as sign and magnitude and the result saturates to 32 signed
// bits.
function automatic longint tod_words(bit [63:0] delta, bit [23:0] num, bit [23:0] den,
                                     bit [23:0] start_rem);
  bit negative;
  bit [127:0] magnitude;
  bit [127:0] scaled;
  bit [127:0] words;
  bit [63:0] negated;
  longint limit;
  negative  = delta[63];
  negated   = -delta;
  magnitude = negative ? 128'(negated) : 128'(delta);
  if (negative && delta == 64'h8000_0000_0000_0000) magnitude = 128'h8000_0000_0000_0000;
  scaled = magnitude * 128'(num);
  if (!negative && scaled < 128'(start_rem)) begin
    negative = 1'b1;
    scaled   = 128'(start_rem) - scaled;
  end else if (!negative) begin
    scaled = scaled - 128'(start_rem);
  end else begin
    scaled = scaled + 128'(start_rem);
  end
  if (negative) words = scaled / 128'(den);
  else words = (scaled + 128'(den) - 1) / 128'(den);
  limit = negative ? 64'sd2147483648 : 64'sd2147483647;
  if (words > 128'(limit)) return negative ? -limit : limit;
  return negative ? -longint'(words[63:0]) : longint'(words[63:0]);
endfunction
