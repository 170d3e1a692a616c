// TRAFFIC SOURCES
// Each source yields the bytes that arrive at one Alloc-ID queue per upstream frame.
virtual class sgn_traffic;
  string kind;

  pure virtual function int unsigned arrivals();
  pure virtual function real mean_rate();

  function real measure(int unsigned frames);
    longint unsigned total;
    total = 0;
    for (int unsigned i = 0; i < frames; i++) total += arrivals();
    return real'(total) / real'(frames);
  endfunction

  static function real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction
endclass

class sgn_traffic_cbr extends sgn_traffic;
  real rate;
  protected real residue;

  function new(real rate);
    this.kind = "constant";
    this.rate = rate;
    this.residue = uniform();
  endfunction

  virtual function int unsigned arrivals();
    int unsigned bytes;
    residue += rate;
    bytes = int'($floor(residue));
    residue -= real'(bytes);
    return bytes;
  endfunction

  virtual function real mean_rate();
    return rate;
  endfunction
endclass

class sgn_traffic_on_off extends sgn_traffic;
  real peak_rate;
  real mean_on_frames;
  real mean_off_frames;
  protected bit on;
  protected real residue;

  function new(real peak_rate, real mean_on_frames, real mean_off_frames);
    this.kind = "on-off";
    this.peak_rate = peak_rate;
    this.mean_on_frames = mean_on_frames;
    this.mean_off_frames = mean_off_frames;
    this.on = uniform() < mean_on_frames / (mean_on_frames + mean_off_frames);
  endfunction

  virtual function int unsigned arrivals();
    int unsigned bytes;
    bytes = 0;
    if (on) begin
      residue += peak_rate;
      bytes = int'($floor(residue));
      residue -= real'(bytes);
    end

    // Geometric sojourn in each state
    if (uniform() < 1.0 / (on ? mean_on_frames : mean_off_frames)) on = !on;
    return bytes;
  endfunction

  virtual function real mean_rate();
    return peak_rate * mean_on_frames / (mean_on_frames + mean_off_frames);
  endfunction
endclass

class sgn_traffic_pareto extends sgn_traffic;
  int unsigned opportunities;  // packet opportunities per frame
  real packet_chance;  // per opportunity
  real alpha;
  real min_packet;
  real max_packet;

  function new(real mean_rate, real alpha = 1.3, real min_packet = 64.0, real max_packet = 9000.0);
    this.kind = "heavy-tailed";
    this.opportunities = 16;
    this.alpha = alpha;
    this.min_packet = min_packet;
    this.max_packet = max_packet;
    this.packet_chance = mean_rate / (mean_packet() * real'(opportunities));
    if (this.packet_chance > 1.0) this.packet_chance = 1.0;
  endfunction

  // Mean of a Pareto size truncated at max_packet
  function real mean_packet();
    return min_packet + $pow(min_packet, alpha) *
        ($pow(max_packet, 1.0 - alpha) - $pow(min_packet, 1.0 - alpha)) / (1.0 - alpha);
  endfunction

  function int unsigned packet_size();
    real size;
    size = min_packet * $pow(uniform(), -1.0 / alpha);
    if (size > max_packet) size = max_packet;
    return int'($floor(size));
  endfunction

  virtual function int unsigned arrivals();
    int unsigned bytes;
    bytes = 0;
    for (int unsigned i = 0; i < opportunities; i++) if (uniform() < packet_chance) bytes += packet_size();
    return bytes;
  endfunction

  virtual function real mean_rate();
    return packet_chance * real'(opportunities) * mean_packet();
  endfunction
endclass

// Picks one of the three source shapes for a wanted mean rate.
function automatic sgn_traffic make_traffic(real mean_rate);
  sgn_traffic_cbr steady;
  sgn_traffic_on_off bursty;
  sgn_traffic_pareto heavy;
  real on_frames;
  real off_frames;
  case ($urandom_range(2))
    0: begin
      steady = new(mean_rate);
      return steady;
    end
    1: begin
      on_frames = 2.0 + real'($urandom_range(30));
      off_frames = 2.0 + real'($urandom_range(60));
      bursty = new(mean_rate * (on_frames + off_frames) / on_frames, on_frames, off_frames);
      return bursty;
    end
    default: begin
      heavy = new(mean_rate);
      return heavy;
    end
  endcase
endfunction
