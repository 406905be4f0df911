// =============================================================================
// rdg_comp_model_pkg.sv : reference arithmetic of the compounder
// =============================================================================

package rdg_comp_model_pkg;

  // ---------------------------------------------------------------------------
  // Number formats
  // ---------------------------------------------------------------------------
  function automatic longint sat_to(input longint value, input int width, inout int events);
    longint top;
    longint bottom;
    top    = (longint'(1) << (width - 1)) - 1;
    bottom = -(longint'(1) << (width - 1));
    if (value > top) begin
      events++;
      return top;
    end
    if (value < bottom) begin
      events++;
      return bottom;
    end
    return value;
  endfunction

  // floor((v + 2^(k-1)) / 2^k), rnd(v, 0) = v
  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Accumulation
  // ---------------------------------------------------------------------------
  function automatic longint accumulate(input longint acc, input longint sample, inout int events);
    return sat_to(acc + sample, 32, events);
  endfunction

  // ---------------------------------------------------------------------------
  // Log table, from its definition
  // ---------------------------------------------------------------------------
  function automatic int log_table(input int index);
    real value;
    value = 256.0 * $ln(1.0 + (2.0 * index + 1.0) / 512.0) / $ln(2.0);
    return int'($floor(value + 0.5));
  endfunction

  // ---------------------------------------------------------------------------
  // Magnitude, log level and pixel
  // ---------------------------------------------------------------------------
  // Returns the detected level D of the arithmetic document, section 5.2
  function automatic int level(input longint re, input longint im);
    longint larger;
    longint smaller;
    longint x;
    longint y;
    longint next_x;
    longint next_y;
    int     zeros;
    int     e;
    int     msb;
    int     index;

    larger  = (re < 0) ? -re : re;
    smaller = (im < 0) ? -im : im;
    if (smaller > larger) begin
      x       = larger;
      larger  = smaller;
      smaller = x;
    end
    if (larger == 0) begin
      larger = 1;
    end

    zeros = 0;
    while (((larger << zeros) & 64'h8000_0000) == 0) begin
      zeros++;
    end
    x = ((larger << zeros) & 64'hFFFF_FFFF) >> 12;
    y = ((smaller << zeros) & 64'hFFFF_FFFF) >> 12;
    e = 12 - zeros;
    x = x * 4;
    y = y * 4;

    for (int i = 0; i < 12; i++) begin
      if (y >= 0) begin
        next_x = x + (y >>> i);
        next_y = y - (x >>> i);
      end else begin
        next_x = x - (y >>> i);
        next_y = y + (x >>> i);
      end
      x = next_x;
      y = next_y;
    end

    msb = 63;
    while (((x >> msb) & 1) == 0) begin
      msb--;
    end
    if (msb < 21 || msb > 23) begin
      $error("rdg_comp_model: magnitude %0d outside [2^21, 2^24)", x);
    end
    index = int'((x >> (msb - 8)) - 256);
    return 256 * (msb - 2 + e) + log_table(index) - 184;
  endfunction

  // Distance of the level from 256 log2 of the true magnitude
  function automatic real level_error(input longint re, input longint im);
    real magnitude;
    real distance;
    magnitude = $sqrt(real'(re) * real'(re) + real'(im) * real'(im));
    distance  = real'(level(re, im)) - 256.0 * $ln(magnitude) / $ln(2.0);
    return (distance < 0.0) ? -distance : distance;
  endfunction

  function automatic int pixel(input longint re, input longint im, input int gain, input int range,
                               inout int events);
    longint scaled;
    scaled = ((longint'(level(re, im)) + longint'(gain)) * longint'(range) + 32768) >>> 16;
    if (scaled < 0) begin
      events++;
      return 0;
    end
    if (scaled > 255) begin
      events++;
      return 255;
    end
    return int'(scaled);
  endfunction

  // ---------------------------------------------------------------------------
  // Complex image component
  // ---------------------------------------------------------------------------
  function automatic longint complex_part(input longint value, input int shift, inout int events);
    return sat_to(round_shift(value, shift), 16, events);
  endfunction

endpackage
