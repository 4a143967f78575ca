// =============================================================================
// mpsn_adcseq_cal_ref.svh : Second calibration formula for the tests
// =============================================================================

typedef struct {
  int sample;
  bit clamped;
} cal_ref_t;

// Works on the raw 16-bit fields of a calibration entry. The gain is split
// into its integer part (bits 15:14) and its fraction, and the fraction's
// product is built by doubling and adding, so no multiplier, shift of a
// signed value or division of a negative value is used.
function automatic cal_ref_t cal_ref(int mean, logic [15:0] offset_bits, logic [15:0] gain_bits);
  cal_ref_t result;
  longint   offset;
  longint   diff;
  longint   whole;
  longint   part;
  longint   term;
  longint   numerator;
  longint   quotient;
  longint   rounded;
  longint   top;

  // Offset field as two's complement
  offset = longint'(offset_bits);
  if (offset_bits[15]) offset = offset - 65536;
  diff = longint'(mean) - offset;

  // Integer part of the gain, which needs no rounding
  whole = 0;
  if (gain_bits[14]) whole = whole + diff;
  if (gain_bits[15]) whole = whole + diff + diff;

  // Fraction of the gain, 14 bits
  part = 0;
  term = diff;
  for (int i = 0; i < 14; i++) begin
    if (gain_bits[i]) part = part + term;
    term = term + term;
  end

  // Floor of (part + 8192) / 16384 from divisions of non-negative values
  numerator = part + 8192;
  if (numerator >= 0) quotient = numerator / 16384;
  else quotient = -((16383 - numerator) / 16384);
  rounded = whole + quotient;

  // Clamp
  top            = (longint'(1) << AdcW) - 1;
  result.clamped = 1'b0;
  if (rounded < 0) begin
    rounded        = 0;
    result.clamped = 1'b1;
  end else if (rounded > top) begin
    rounded        = top;
    result.clamped = 1'b1;
  end
  result.sample = int'(rounded);
  return result;
endfunction
