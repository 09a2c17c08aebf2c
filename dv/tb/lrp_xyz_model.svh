package lrp_xyz_model_pkg;

  localparam int XYZ_STEPS = 24;
  localparam longint XYZ_R_MAX = 64'sd2097151;
  localparam longint XYZ_R_MIN = -64'sd2097152;
  localparam longint XYZ_G1 = 64'sd1304065748;
  localparam longint XYZ_G2 = 64'sd791897753;
  localparam int XYZ_SHIFT = 39;
  localparam int XYZ_GUARD = 8;

  localparam longint XYZ_ATAN[XYZ_STEPS] = '{
      134217728,
      79233351,
      41864727,
      21251189,
      10666833,
      5338616,
      2669960,
      1335061,
      667541,
      333772,
      166886,
      83443,
      41722,
      20861,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81,
      41,
      20
  };

  // quadrant step and micro-rotations of v by theta
  function automatic void xyz_rotate(input longint v, input bit [15:0] theta, output longint x_out,
                                     output longint y_out);
    longint t;
    longint q;
    longint phi;
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint y_next;

    t = (longint'(theta) + 8192) % 65536;
    q = t / 16384;
    phi = (t % 16384) - 8192;
    case (q)
      0: begin
        x = v;
        y = 0;
      end
      1: begin
        x = 0;
        y = v;
      end
      2: begin
        x = -v;
        y = 0;
      end
      default: begin
        x = 0;
        y = -v;
      end
    endcase
    z = phi * 16384;

    for (int i = 0; i < XYZ_STEPS; i++) begin
      if (z >= 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - XYZ_ATAN[i];
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + XYZ_ATAN[i];
      end
      x = x_next;
      y = y_next;
    end
    x_out = x;
    y_out = y;
  endfunction

  function automatic longint xyz_saturate(input longint range16);
    if (range16 > XYZ_R_MAX) return XYZ_R_MAX;
    if (range16 < XYZ_R_MIN) return XYZ_R_MIN;
    return range16;
  endfunction

  // gain and rounding to nearest, ties up
  function automatic longint xyz_scale(input longint value, input longint gain);
    longint product;
    product = value * gain + (64'sd1 <<< (XYZ_SHIFT - 1));
    return product >>> XYZ_SHIFT;
  endfunction

  function automatic void xyz_transform(input longint range16, input bit [15:0] eps, input bit [15:0] delta,
                                        input bit [15:0] alpha, output int x, output int y, output int z);
    longint r;
    bit [15:0] az;
    longint rho;
    longint height;
    longint x_rot;
    longint y_rot;

    r = xyz_saturate(range16);
    az = alpha + delta;
    xyz_rotate(r <<< XYZ_GUARD, eps, rho, height);
    xyz_rotate(rho, az, x_rot, y_rot);
    x = int'(xyz_scale(x_rot, XYZ_G2));
    y = int'(xyz_scale(y_rot, XYZ_G2));
    z = int'(xyz_scale(height, XYZ_G1));
  endfunction

  function automatic bit [15:0] scan_alpha(input bit [15:0] a_start, input bit [15:0] a_close);
    bit [15:0] diff_raw;
    shortint diff;
    diff_raw = a_close - a_start;
    diff = shortint'(diff_raw);
    return a_start + 16'(diff >>> 1);
  endfunction

  // double-precision reference, used to check the integer transform
  function automatic void xyz_ideal(input longint range16, input bit [15:0] eps, input bit [15:0] delta,
                                    input bit [15:0] alpha, output real x, output real y, output real z);
    real pi2;
    real r;
    real e;
    real a;
    bit [15:0] az;
    pi2 = 6.283185307179586;
    r = real'(xyz_saturate(range16));
    e = pi2 * real'(shortint'(eps)) / 65536.0;
    az = alpha + delta;
    a = pi2 * real'(az) / 65536.0;
    x = r * $cos(e) * $cos(a);
    y = r * $cos(e) * $sin(a);
    z = r * $sin(e);
  endfunction

  // largest distance of the integer result from the ideal one, in 1/16 LSB
  function automatic real xyz_error(input longint range16, input bit [15:0] eps, input bit [15:0] delta,
                                    input bit [15:0] alpha);
    int x;
    int y;
    int z;
    real x_ideal;
    real y_ideal;
    real z_ideal;
    real worst;
    xyz_transform(range16, eps, delta, alpha, x, y, z);
    xyz_ideal(range16, eps, delta, alpha, x_ideal, y_ideal, z_ideal);
    worst = (real'(x) > x_ideal) ? real'(x) - x_ideal : x_ideal - real'(x);
    if (real'(y) - y_ideal > worst) worst = real'(y) - y_ideal;
    if (y_ideal - real'(y) > worst) worst = y_ideal - real'(y);
    if (real'(z) - z_ideal > worst) worst = real'(z) - z_ideal;
    if (z_ideal - real'(z) > worst) worst = z_ideal - real'(z);
    return worst;
  endfunction

  // checks the angle constants and gains against their definitions, and the transform against the ideal
  // result at the corners and at random cases, and returns the number of failures
  function automatic int xyz_selftest(input int cases, output real worst);
    int failures;
    real gain;
    real err;
    longint expected;
    longint range16;
    bit [15:0] eps;
    bit [15:0] delta;
    bit [15:0] alpha;
    longint ranges[9];
    bit [15:0] angles[12];

    failures = 0;
    worst = 0.0;

    for (int i = 0; i < XYZ_STEPS; i++) begin
      expected = longint'($floor(1073741824.0 * $atan(2.0 ** (-i)) / 6.283185307179586 + 0.5));
      if (expected != XYZ_ATAN[i]) failures++;
    end
    gain = 1.0;
    for (int i = 0; i < XYZ_STEPS; i++) gain = gain / $sqrt(1.0 + 2.0 ** (-2 * i));
    expected = longint'($floor(2147483648.0 * gain + 0.5));
    if (expected != XYZ_G1) failures++;
    expected = longint'($floor(2147483648.0 * gain * gain + 0.5));
    if (expected != XYZ_G2) failures++;

    // scan angle examples of the halving
    if (scan_alpha(16'd100, 16'd103) != 16'd101) failures++;
    if (scan_alpha(16'd100, 16'd97) != 16'd98) failures++;
    if (scan_alpha(16'hFFFE, 16'd2) != 16'd0) failures++;
    if (scan_alpha(16'd2, 16'hFFFE) != 16'd0) failures++;

    ranges = '{0, 1, -1, 1000, -1000, 1048576, -1048576, XYZ_R_MAX, XYZ_R_MIN};
    angles = '{16'h0000, 16'h2000, 16'h1FFF, 16'hE000, 16'hDFFF, 16'h4000, 16'hC000, 16'h8000, 16'h7FFF,
               16'h6000, 16'h3FFF, 16'h0001};
    foreach (ranges[i]) begin
      foreach (angles[j]) begin
        foreach (angles[k]) begin
          err = xyz_error(ranges[i], angles[j], angles[k], 16'h0000);
          if (err > worst) worst = err;
          if (err >= 1.0) failures++;
        end
      end
    end

    for (int n = 0; n < cases; n++) begin
      range16 = longint'($urandom_range(0, 32'h3FFFFF)) - 64'sd2097152;
      if (n % 8 == 0) range16 = range16 * 2;
      eps = 16'($urandom);
      delta = 16'($urandom);
      alpha = 16'($urandom);
      err = xyz_error(range16, eps, delta, alpha);
      if (err > worst) worst = err;
      if (err >= 1.0) failures++;
    end
    return failures;
  endfunction

  class lrp_angle_table;
    bit [15:0] eps[64];
    bit [15:0] delta[64];

    function new();
      clear();
    endfunction

    function bit [31:0] word(int c);
      return {delta[c], eps[c]};
    endfunction

    function void clear();
      foreach (eps[c]) begin
        eps[c] = '0;
        delta[c] = '0;
      end
    endfunction

    function void set_row(int c, bit [15:0] elevation, bit [15:0] azimuth);
      eps[c] = elevation;
      delta[c] = azimuth;
    endfunction

    function void set_word(int c, bit [31:0] value);
      eps[c] = value[15:0];
      delta[c] = value[31:16];
    endfunction

    function void fill_random();
      foreach (eps[c]) begin
        eps[c] = 16'($urandom);
        delta[c] = 16'($urandom);
      end
    endfunction

    // a scanner-like table: elevations spread over a fan, small azimuth offsets
    function void fill_fan(int spread, int offset);
      foreach (eps[c]) begin
        eps[c] = 16'((c - 32) * spread);
        delta[c] = 16'(((c % 4) - 2) * offset);
      end
    endfunction

    function void copy(lrp_angle_table other);
      eps = other.eps;
      delta = other.delta;
    endfunction

    function bit same(lrp_angle_table other);
      return eps == other.eps && delta == other.delta;
    endfunction
  endclass

endpackage
