package hmp_carrier_csd_pkg;

  // a 20-digit form holds any coefficient of up to 19 bits
  localparam int unsigned CSD_DIGITS = 20;

  // Constant products are summed in groups of at most GROUP_DIGITS nonzero
  // digits before the first register, and a tree level adds at most
  // TREE_RADIX operands, so every stage stays within about one 18x18
  // multiplier, whose Booth tree has nine rows.
  localparam int unsigned GROUP_DIGITS = 8;
  localparam int unsigned TREE_RADIX = 8;

  typedef logic [CSD_DIGITS-1:0] digit_mask_t;

  // non-adjacent form, one mask per digit sign
  function automatic digit_mask_t csd_mask(int value, bit negative);
    digit_mask_t mask = '0;
    int rest = value;
    for (int d = 0; d < CSD_DIGITS; d++) begin
      if ((rest & 1) != 0) begin
        if ((rest & 3) == 1) begin
          mask[d] = !negative;
          rest = rest - 1;
        end else begin
          mask[d] = negative;
          rest = rest + 1;
        end
      end
      rest = rest >>> 1;
    end
    return mask;
  endfunction

  // position of the lowest set bit, 0 for an empty mask
  function automatic int unsigned lowest_digit(digit_mask_t mask);
    for (int d = 0; d < CSD_DIGITS; d++) begin
      if (mask[d]) begin
        return d;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned csd_weight(int value);
    return $countones(csd_mask(value, 1'b0)) + $countones(csd_mask(value, 1'b1));
  endfunction

  // signed width that holds every value from -magnitude to +magnitude
  function automatic int unsigned signed_width(longint magnitude);
    return $clog2(magnitude + 1) + 1;
  endfunction

  function automatic longint magnitude(int value);
    return (value < 0) ? -longint'(value) : longint'(value);
  endfunction

endpackage
