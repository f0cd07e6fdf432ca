// Bit-true model of the stage-2 arithmetic, written from the interface specification
package tb_stage2_model_pkg;

  localparam longint ATAN[16] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81
  };

  function automatic longint wrap(longint value, int bits);
    longint m;
    m = value & ((64'sd1 <<< bits) - 1);
    if (m >= (64'sd1 <<< (bits - 1))) m -= 64'sd1 <<< bits;
    return m;
  endfunction

  function automatic void rotate(input longint in_x, input longint in_y, input longint angle,
                                 input int n, input int guard, input bit fold, output longint out_x,
                                 output longint out_y);
    longint x, y, z, x_old;
    x = in_x * (64'sd1 <<< guard);
    y = in_y * (64'sd1 <<< guard);
    z = wrap(angle, 24);
    if (fold && (z < -(64'sd1 <<< 22) || z >= (64'sd1 <<< 22))) begin
      x = -x;
      y = -y;
      z = wrap(z - (64'sd1 <<< 23), 24);
    end
    for (int i = 0; i < n; i++) begin
      x_old = x;
      if (z >= 0) begin
        x = x - (y >>> i);
        y = y + (x_old >>> i);
        z = z - ATAN[i];
      end else begin
        x = x + (y >>> i);
        y = y - (x_old >>> i);
        z = z + ATAN[i];
      end
    end
    out_x = x;
    out_y = y;
  endfunction

  function automatic int bit_length(longint value);
    int length = 0;
    while (value != 0) begin
      value = value >>> 1;
      length++;
    end
    return length;
  endfunction

  function automatic int magnitude_bits(longint value);
    return (value >= 0) ? bit_length(value) : bit_length(-value - 1);
  endfunction

  function automatic void normalize(input longint in_x, input longint in_y, input int bits,
                                    output longint out_x, output longint out_y);
    int sbx, sby, e;
    sbx = magnitude_bits(in_x);
    sby = magnitude_bits(in_y);
    e   = ((sbx > sby) ? sbx : sby) - bits;
    if (e >= 0) begin
      out_x = in_x >>> e;
      out_y = in_y >>> e;
    end else begin
      out_x = in_x * (64'sd1 <<< -e);
      out_y = in_y * (64'sd1 <<< -e);
    end
  endfunction

  function automatic void paired(input longint vx, input longint vy, input longint sx,
                                 input longint sy, output longint angle, output longint out_x,
                                 output longint out_y);
    longint x, y, z, rx, ry, x_old, rx_old;
    x  = vx * 8;
    y  = vy * 8;
    z  = 0;
    rx = sx * 4;
    ry = sy * 4;
    if (x < 0) begin
      x  = -x;
      y  = -y;
      z  = 64'sd1 <<< 23;
      rx = -rx;
      ry = -ry;
    end
    for (int i = 0; i < 15; i++) begin
      x_old  = x;
      rx_old = rx;
      if (y >= 0) begin
        x  = x + (y >>> i);
        y  = y - (x_old >>> i);
        z  = z + ATAN[i];
        rx = rx + (ry >>> i);
        ry = ry - (rx_old >>> i);
      end else begin
        x  = x - (y >>> i);
        y  = y + (x_old >>> i);
        z  = z - ATAN[i];
        rx = rx - (ry >>> i);
        ry = ry + (rx_old >>> i);
      end
    end
    angle = wrap(z, 24);
    out_x = (rx + 2) >>> 2;
    out_y = (ry + 2) >>> 2;
  endfunction

  function automatic longint slice_axis(longint value, longint spacing, int limit);
    int count = 0;
    longint level;
    for (int j = -5; j <= 5; j++) begin
      if (value >= 2 * j * spacing) count++;
    end
    level = 2 * count - 11;
    if (level > limit) level = limit;
    if (level < -limit) level = -limit;
    return level;
  endfunction

  function automatic void slice(input longint in_re, input longint in_im, input longint spacing,
                                input int modulation, output longint out_re, output longint out_im,
                                output bit pulled);
    int limit;
    bit corner;
    longint inner;
    case (modulation)
      0: limit = 3;
      1: limit = 5;
      2: limit = 7;
      default: limit = 11;
    endcase
    out_re = slice_axis(in_re, spacing, limit);
    out_im = slice_axis(in_im, spacing, limit);
    corner = 1'b0;
    inner  = 0;
    if (modulation == 1 && (out_re == 5 || out_re == -5) && (out_im == 5 || out_im == -5)) begin
      corner = 1'b1;
      inner  = 3;
    end
    if (modulation == 3 && (out_re >= 9 || out_re <= -9) && (out_im >= 9 || out_im <= -9)) begin
      corner = 1'b1;
      inner  = 7;
    end
    pulled = corner;
    if (corner) begin
      if ((in_im < 0 ? -in_im : in_im) <= (in_re < 0 ? -in_re : in_re)) begin
        out_im = (out_im < 0) ? -inner : inner;
      end else begin
        out_re = (out_re < 0) ? -inner : inner;
      end
    end
  endfunction

  // Multiplies by j**turns
  function automatic void quarter_turn(inout longint re, inout longint im, input int turns);
    longint old;
    for (int k = 0; k < (turns & 3); k++) begin
      old = re;
      re  = -im;
      im  = old;
    end
  endfunction

endpackage
