// Array scene and host models

package dln_scene_pkg;

  // Rates and geometry
  localparam real PI = 3.14159265358979323846;
  localparam real LIGHT_SPEED = 299792458.0;
  localparam real SAMPLE_RATE = 460.8e6;
  localparam real SUB_SPACING = 14.4e6;
  localparam real CARRIER = 19.7e9;
  localparam real BAND_TOP = CARRIER + SAMPLE_RATE / 2.0;
  localparam real PITCH = LIGHT_SPEED / BAND_TOP / 2.0;
  localparam int unsigned COLUMNS = 8;
  localparam int unsigned ROWS = 4;
  localparam int unsigned SUBBANDS = 32;
  localparam int unsigned REGION_WORDS = 1024;

  // Interpolator and bulk delay in samples
  localparam int unsigned INTERP_TAPS = 32;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned BULK_DELAY = 24;

  typedef struct {
    real re;
    real im;
  } cplx_t;

  typedef enum int {
    SOURCE_QAM,
    SOURCE_CW,
    SOURCE_NOISE
  } source_kind_e;

  function automatic cplx_t cplx(real re, real im);
    cplx.re = re;
    cplx.im = im;
  endfunction

  function automatic cplx_t cmul(cplx_t a, cplx_t b);
    cmul.re = a.re * b.re - a.im * b.im;
    cmul.im = a.re * b.im + a.im * b.re;
  endfunction

  function automatic cplx_t cexpj(real phase);
    cexpj.re = $cos(phase);
    cexpj.im = $sin(phase);
  endfunction

  function automatic real sinc(real t);
    if (t > -1.0e-12 && t < 1.0e-12) return 1.0;
    return $sin(PI * t) / (PI * t);
  endfunction

  // Zeroth-order modified Bessel function, for the Kaiser window
  function automatic real bessel_i0(real x);
    real term = 1.0;
    real total = 1.0;
    for (int i = 1; i < 40; i++) begin
      term = term * (x / (2.0 * i)) * (x / (2.0 * i));
      total += term;
    end
    return total;
  endfunction

  function automatic real kaiser(real t, real half_width, real beta);
    real ratio = t / half_width;
    if (ratio <= -1.0 || ratio >= 1.0) return 0.0;
    return bessel_i0(beta * $sqrt(1.0 - ratio * ratio)) / bessel_i0(beta);
  endfunction

  // Round and clip to a signed 16-bit part
  function automatic logic signed [15:0] quantize16(real value);
    real rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (rounded > 32767.0) return 16'sh7fff;
    if (rounded < -32768.0) return 16'sh8000;
    return 16'(int'(rounded));
  endfunction

  function automatic logic [31:0] pack_cplx(cplx_t value);
    logic signed [15:0] re = quantize16(value.re);
    logic signed [15:0] im = quantize16(value.im);
    return {im, re};
  endfunction

  // Element position in metres, element e sits in row e / 8 and column e % 8
  function automatic real elem_x(int unsigned e);
    return (real'(e % COLUMNS) - (COLUMNS - 1) / 2.0) * PITCH;
  endfunction

  function automatic real elem_y(int unsigned e);
    return (real'(e / COLUMNS) - (ROWS - 1) / 2.0) * PITCH;
  endfunction

  // Arrival delay in samples at element e for direction cosines (u, v), zero at the array centre
  function automatic real arrival_delay(int unsigned e, real u, real v);
    return -(elem_x(e) * u + elem_y(e) * v) / LIGHT_SPEED * SAMPLE_RATE;
  endfunction

  // Centre frequency of subband k in Hz, subbands 16 to 31 are negative frequencies
  function automatic real subband_freq(int unsigned k);
    return (k < SUBBANDS / 2) ? real'(k) * SUB_SPACING : (real'(k) - SUBBANDS) * SUB_SPACING;
  endfunction

  // Seeded xorshift64* generator, independent of simulator seeding
  class dln_scene_rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
    endfunction

    function logic [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
    endfunction

    function cplx_t cgauss(real rms);
      cgauss.re = rms * gauss();
      cgauss.im = rms * gauss();
    endfunction
  endclass

  // One emitter: its waveform at the array centre and its direction
  class dln_scene_source;
    source_kind_e kind;
    real u;
    real v;
    real amplitude;
    real offset_hz;
    int unsigned samples_per_symbol;
    real shape[];
    cplx_t symbols[];
    real history_re[2*HISTORY];
    real history_im[2*HISTORY];
    int unsigned head;
    longint unsigned step_count;
    dln_scene_rng rng;

    function new(source_kind_e kind, real u, real v, real amplitude, real offset_hz,
                 longint unsigned seed);
      this.kind = kind;
      this.u = u;
      this.v = v;
      this.amplitude = amplitude;
      this.offset_hz = offset_hz;
      rng = new(seed);
      step_count = 0;
      head = 0;
      foreach (history_re[i]) begin
        history_re[i] = 0.0;
        history_im[i] = 0.0;
      end
    endfunction

    // Root-raised-cosine pulse over eight symbols, scaled for unit output power
    function void set_qam(int unsigned sps, real rolloff);
      int unsigned length = 8 * sps;
      real energy = 0.0;
      samples_per_symbol = sps;
      shape = new[length];
      for (int unsigned i = 0; i < length; i++) begin
        real t = (real'(i) - (length - 1) / 2.0) / sps;
        real corner = 4.0 * rolloff * t;
        if (corner > 0.999999 && corner < 1.000001 || corner < -0.999999 && corner > -1.000001)
          shape[i] = rolloff / $sqrt(
              2.0
          ) * ((1.0 + 2.0 / PI) * $sin(
              PI / (4.0 * rolloff)
          ) + (1.0 - 2.0 / PI) * $cos(
              PI / (4.0 * rolloff)
          ));
        else if (t > -1.0e-9 && t < 1.0e-9) shape[i] = 1.0 - rolloff + 4.0 * rolloff / PI;
        else
          shape[i] = ($sin(
              PI * t * (1.0 - rolloff)
          ) + corner * $cos(
              PI * t * (1.0 + rolloff)
          )) / (PI * t * (1.0 - corner * corner));
        energy += shape[i] * shape[i];
      end
      foreach (shape[i]) shape[i] = shape[i] * $sqrt(sps / energy);
      symbols = new[8];
      foreach (symbols[i]) symbols[i] = cplx(0.0, 0.0);
    endfunction

    // Lowpass for band-limited noise, bandwidth in Hz, scaled for unit output power
    function void set_noise(real bandwidth);
      int unsigned length = 33;
      real energy = 0.0;
      real cutoff = bandwidth / SAMPLE_RATE;
      shape = new[length];
      for (int unsigned i = 0; i < length; i++) begin
        real t = real'(i) - (length - 1) / 2.0;
        shape[i] = cutoff * sinc(cutoff * t) * kaiser(t, (length + 1) / 2.0, 6.0);
        energy += shape[i] * shape[i];
      end
      foreach (shape[i]) shape[i] = shape[i] / $sqrt(energy);
      symbols = new[length];
      foreach (symbols[i]) symbols[i] = cplx(0.0, 0.0);
    endfunction

    function cplx_t qam16();
      int unsigned bits = 32'(rng.next() >> 60);
      real scale = 1.0 / $sqrt(10.0);
      qam16.re = (2.0 * (bits & 3) - 3.0) * scale;
      qam16.im = (2.0 * (bits >> 2) - 3.0) * scale;
    endfunction

    // Waveform sample at the array centre, before any delay
    function cplx_t base(longint unsigned n);
      cplx_t value = cplx(0.0, 0.0);
      int unsigned phase;
      case (kind)
        SOURCE_QAM: begin
          phase = int'(n % longint'(samples_per_symbol));
          if (phase == 0) begin
            for (int i = symbols.size() - 1; i > 0; i--) symbols[i] = symbols[i-1];
            symbols[0] = qam16();
          end
          foreach (symbols[i]) begin
            value.re += symbols[i].re * shape[phase+i*samples_per_symbol];
            value.im += symbols[i].im * shape[phase+i*samples_per_symbol];
          end
        end
        SOURCE_NOISE: begin
          for (int i = symbols.size() - 1; i > 0; i--) symbols[i] = symbols[i-1];
          symbols[0] = rng.cgauss($sqrt(0.5));
          foreach (symbols[i]) begin
            value.re += symbols[i].re * shape[i];
            value.im += symbols[i].im * shape[i];
          end
        end
        default: value = cplx(1.0, 0.0);
      endcase
      value = cmul(value, cexpj(2.0 * PI * offset_hz * real'(n) / SAMPLE_RATE));
      value.re *= amplitude;
      value.im *= amplitude;
      return value;
    endfunction

    // Advance one sample time, the newest sample sits at head and again at head + HISTORY
    function void step();
      cplx_t value = base(step_count);
      head = (head == 0) ? HISTORY - 1 : head - 1;
      history_re[head] = value.re;
      history_im[head] = value.im;
      history_re[head+HISTORY] = value.re;
      history_im[head+HISTORY] = value.im;
      step_count++;
    endfunction
  endclass

  // Planar array scene producing one complex 16-bit sample per element and sample time
  class dln_scene;
    int unsigned n_elem;
    int unsigned elem_site[];
    real gain_error[];
    real phase_error[];
    real delay_error[];
    real noise_rms;
    dln_scene_source sources[$];
    real taps[];
    int unsigned tap_start[][];
    cplx_t carrier[][];
    longint unsigned time_now;
    longint unsigned clip_count;
    dln_scene_rng rng;

    // The small build uses the bottom row (sites 0 to 7) of the 8x4 array
    function new(int unsigned n_elem, longint unsigned seed);
      this.n_elem = n_elem;
      elem_site   = new[n_elem];
      foreach (elem_site[e]) elem_site[e] = e;
      gain_error  = new[n_elem];
      phase_error = new[n_elem];
      delay_error = new[n_elem];
      foreach (gain_error[e]) begin
        gain_error[e]  = 1.0;
        phase_error[e] = 0.0;
        delay_error[e] = 0.0;
      end
      noise_rms = 0.0;
      rng = new(seed);
      time_now = 0;
      clip_count = 0;
    endfunction

    // Draw element errors: gain in dB, phase in degrees, delay in samples (uniform, +-)
    function void draw_errors(real gain_db, real phase_deg, real delay_samples);
      foreach (gain_error[e]) begin
        gain_error[e]  = 10.0 ** ((2.0 * rng.uniform() - 1.0) * gain_db / 20.0);
        phase_error[e] = (2.0 * rng.uniform() - 1.0) * phase_deg * PI / 180.0;
        delay_error[e] = (2.0 * rng.uniform() - 1.0) * delay_samples;
      end
    endfunction

    function dln_scene_source add_qam(real u, real v, real rms, real offset_hz, int unsigned sps,
                                      real rolloff);
      dln_scene_source source = new(SOURCE_QAM, u, v, rms, offset_hz, rng.next());
      source.set_qam(sps, rolloff);
      sources.push_back(source);
      return source;
    endfunction

    function dln_scene_source add_cw(real u, real v, real rms, real freq_hz);
      dln_scene_source source = new(SOURCE_CW, u, v, rms, freq_hz, rng.next());
      sources.push_back(source);
      return source;
    endfunction

    function dln_scene_source add_noise(real u, real v, real rms, real offset_hz, real bandwidth);
      dln_scene_source source = new(SOURCE_NOISE, u, v, rms, offset_hz, rng.next());
      source.set_noise(bandwidth);
      sources.push_back(source);
      return source;
    endfunction

    // Fix the interpolators once the sources and errors are set
    function void build();
      taps = new[sources.size() * n_elem * INTERP_TAPS];
      tap_start = new[sources.size()];
      carrier = new[sources.size()];
      foreach (sources[s]) begin
        tap_start[s] = new[n_elem];
        carrier[s]   = new[n_elem];
        for (int unsigned e = 0; e < n_elem; e++) begin
          real geometric = arrival_delay(elem_site[e], sources[s].u, sources[s].v);
          real delay = BULK_DELAY + geometric + delay_error[e];
          int  whole = int'($floor(delay));
          real fraction = delay - whole;

          // Apply the carrier phase of the geometric delay, then the element phase and gain
          carrier[s][e] =
              cmul(cexpj(-2.0 * PI * CARRIER * geometric / SAMPLE_RATE), cexpj(phase_error[e]));
          carrier[s][e].re *= gain_error[e];
          carrier[s][e].im *= gain_error[e];

          // Build a windowed sinc for the baseband delay, centred on the fraction
          tap_start[s][e] = whole - INTERP_TAPS / 2 + 1;
          for (int unsigned i = 0; i < INTERP_TAPS; i++) begin
            real t = real'(i) - (INTERP_TAPS / 2 - 1) - fraction;
            taps[(s*n_elem+e)*INTERP_TAPS+i] = sinc(t) * kaiser(t, INTERP_TAPS / 2.0, 8.0);
          end
        end
      end
    endfunction

    // Produce the element samples of the next sample time
    function void step(ref logic [31:0] samples[]);
      real total_re[] = new[n_elem];
      real total_im[] = new[n_elem];
      foreach (total_re[e]) begin
        cplx_t noise = rng.cgauss(noise_rms);
        total_re[e] = noise.re;
        total_im[e] = noise.im;
      end

      // Add every source, delayed and rotated per element
      foreach (sources[s]) begin
        dln_scene_source source = sources[s];
        real past_re[2*HISTORY];
        real past_im[2*HISTORY];
        int unsigned head;
        source.step();
        past_re = source.history_re;
        past_im = source.history_im;
        head = source.head;
        for (int unsigned e = 0; e < n_elem; e++) begin
          cplx_t delayed = cplx(0.0, 0.0);
          if (source.kind == SOURCE_CW) begin
            real delay = BULK_DELAY + arrival_delay(
                elem_site[e], source.u, source.v
            ) + delay_error[e];
            delayed = cexpj(2.0 * PI * source.offset_hz * (real'(time_now) - delay) / SAMPLE_RATE);
            delayed.re *= source.amplitude;
            delayed.im *= source.amplitude;
          end else begin
            int unsigned first = head + tap_start[s][e];
            int unsigned base_tap = (s * n_elem + e) * INTERP_TAPS;
            for (int unsigned i = 0; i < INTERP_TAPS; i++) begin
              delayed.re += taps[base_tap+i] * past_re[first+i];
              delayed.im += taps[base_tap+i] * past_im[first+i];
            end
          end
          delayed = cmul(delayed, carrier[s][e]);
          total_re[e] += delayed.re;
          total_im[e] += delayed.im;
        end
      end

      // Quantize to 16-bit parts and count clipped samples
      samples = new[n_elem];
      foreach (samples[e]) begin
        if (total_re[e] > 32767.0 || total_re[e] < -32768.0 || total_im[e] > 32767.0
            || total_im[e] < -32768.0)
          clip_count++;
        samples[e] = pack_cplx(cplx(total_re[e], total_im[e]));
      end
      time_now++;
    endfunction
  endclass

  // Firmware view: quiescent and blocking weights in the loader's word format
  class dln_host;
    int unsigned n_elem;
    int unsigned elem_site[];

    function new(int unsigned n_elem);
      this.n_elem = n_elem;
      elem_site   = new[n_elem];
      foreach (elem_site[e]) elem_site[e] = e;
    endfunction

    // True-time-delay weight of element e in subband k that aligns direction (u, v)
    function cplx_t steer(int unsigned k, int unsigned e, real u, real v);
      real delay = arrival_delay(elem_site[e], u, v) / SAMPLE_RATE;
      return cexpj(2.0 * PI * (CARRIER + subband_freq(k)) * delay);
    endfunction

    static function logic [31:0] q14(cplx_t weight);
      cplx_t scaled = cplx(weight.re * 16384.0, weight.im * 16384.0);
      return pack_cplx(scaled);
    endfunction

    // Quiescent weights of one beam, unit gain towards (u, v)
    function void quiescent(real u, real v, ref logic [31:0] words[REGION_WORDS]);
      foreach (words[i]) words[i] = '0;
      for (int unsigned k = 0; k < SUBBANDS; k++) begin
        for (int unsigned e = 0; e < n_elem; e++) begin
          cplx_t weight = steer(k, e, u, v);
          weight.re /= n_elem;
          weight.im /= n_elem;
          words[32*k+e] = q14(weight);
        end
      end
    endfunction

    // Auxiliary beam towards (u, v) with nulls on the given look directions
    function void blocking(real u, real v, real null_u[$], real null_v[$],
                           ref logic [31:0] words[REGION_WORDS]);
      cplx_t basis [] [];
      cplx_t weight[];
      foreach (words[i]) words[i] = '0;
      for (int unsigned k = 0; k < SUBBANDS; k++) begin
        weight = new[n_elem];
        for (int unsigned e = 0; e < n_elem; e++) weight[e] = steer(k, e, u, v);

        // Orthonormalize the look-direction weights by Gram-Schmidt
        basis = new[null_u.size()];
        foreach (null_u[d]) begin
          basis[d] = new[n_elem];
          for (int unsigned e = 0; e < n_elem; e++) basis[d][e] = steer(k, e, null_u[d], null_v[d]);
          for (int b = 0; b < d; b++) project_out(basis[d], basis[b]);
          normalize(basis[d]);
        end

        // Remove every look direction from the auxiliary weights
        foreach (basis[b]) project_out(weight, basis[b]);
        for (int unsigned e = 0; e < n_elem; e++) begin
          weight[e].re /= n_elem;
          weight[e].im /= n_elem;
          words[32*k+e] = q14(weight[e]);
        end
      end
    endfunction

    static function void project_out(ref cplx_t target[], ref cplx_t unit[]);
      cplx_t dot = cplx(0.0, 0.0);
      foreach (target[e]) begin
        dot.re += unit[e].re * target[e].re + unit[e].im * target[e].im;
        dot.im += unit[e].re * target[e].im - unit[e].im * target[e].re;
      end
      foreach (target[e]) begin
        cplx_t part = cmul(unit[e], dot);
        target[e].re -= part.re;
        target[e].im -= part.im;
      end
    endfunction

    static function void normalize(ref cplx_t target[]);
      real norm = 0.0;
      foreach (target[e]) norm += target[e].re ** 2 + target[e].im ** 2;
      norm = $sqrt(norm);
      if (norm == 0.0) return;
      foreach (target[e]) begin
        target[e].re /= norm;
        target[e].im /= norm;
      end
    endfunction

    // Pass-through weights, beam element gets unity in every subband
    static function void pass_through(int unsigned e, ref logic [31:0] words[REGION_WORDS]);
      foreach (words[i]) words[i] = '0;
      for (int unsigned k = 0; k < SUBBANDS; k++) words[32*k+e] = 32'h0000_4000;
    endfunction

    // Beat i of a region, four words, lowest address in the low bits
    static function logic [127:0] beat(const ref logic [31:0] words[REGION_WORDS], int unsigned i);
      return {words[4*i+3], words[4*i+2], words[4*i+1], words[4*i]};
    endfunction
  endclass

endpackage
