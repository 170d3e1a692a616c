// TIER_CHANGE
// Saturated non-reporting contenders in an underloaded port, so each gets surplus whenever it is eligible.
// One modify per Alloc-ID then changes its service type, with no SImin event live (SImin 1) or with one
// live (SImin 6). From the modify on, surplus must follow the new type: every frame, every SImin frames,
// or never for assured.
class sgn_test_tier_change extends sgn_surplus_test;
  int unsigned settle_frames = 12;
  int unsigned measured_frames = 40;
  int unsigned before_frames = 6;

  function new(sgn_env env);
    super.new("tier_change", env);
    period = 2_500;
    cycle_limit = longint'(settle_frames + measured_frames + 60) * period + 2_000_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec old_specs[$];
    sgn_alloc_spec new_specs[$];
    string names[$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] target;

    env.start();
    env.scoreboard.keep_history = 1;
    cfg = surplus_cfg(MAX_CAPACITY, 0, 16, 40, 1_000, 2_400);
    env.write_port_cfg(0, cfg, 1);

    // Service before and after the modify
    add_case(old_specs, new_specs, names, 1, SVC_BEST_EFFORT, SVC_NON_ASSURED, 1, 1, "best effort to non-assured");
    add_case(old_specs, new_specs, names, 2, SVC_NON_ASSURED, SVC_BEST_EFFORT, 1, 1, "non-assured to best effort");
    add_case(old_specs, new_specs, names, 3, SVC_ASSURED, SVC_NON_ASSURED, 1, 1, "assured to non-assured");
    add_case(old_specs, new_specs, names, 4, SVC_ASSURED, SVC_BEST_EFFORT, 1, 1, "assured to best effort");
    add_case(old_specs, new_specs, names, 5, SVC_NON_ASSURED, SVC_ASSURED, 1, 1, "non-assured to assured");
    add_case(old_specs, new_specs, names, 6, SVC_BEST_EFFORT, SVC_NON_ASSURED, 6, 1,
             "best effort to non-assured, SImin event live");
    add_case(old_specs, new_specs, names, 7, SVC_NON_ASSURED, SVC_BEST_EFFORT, 6, 1,
             "non-assured to best effort, SImin event live");
    add_case(old_specs, new_specs, names, 8, SVC_BEST_EFFORT, SVC_BEST_EFFORT, 1, 3, "best effort, weight only");
    specs[0] = old_specs;

    env.framer[0].usage_enable = 1;
    env.framer[0].loop_delay = cfg.loop_delay;
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    wait_ticks(0, settle_frames);

    // Every modify for one list frame
    target = env.model.list_frame[0] + FRAME_W'(3);
    foreach (new_specs[c]) begin
      bit accepted;
      env.stage(COMMIT_MODIFY, new_specs[c].alloc_id(), new_specs[c].ctx, 0, accepted, 1, target);
      if (!accepted) fail($sformatf("%s: modify for frame %0d refused", names[c], target));
    end
    wait_ticks(0, measured_frames + 6);
    env.finish(16);

    foreach (new_specs[c]) check_case(old_specs[c], new_specs[c], names[c], cfg, target);
  endtask

  function void add_case(ref sgn_alloc_spec old_specs[$], ref sgn_alloc_spec new_specs[$], ref string names[$],
                         input int unsigned local_index, input service_e from, input service_e to,
                         input int unsigned si_min, input int unsigned weight, input string name);
    old_specs.push_back(contender(0, local_index, 10 + local_index, 0, from, 0, 40, 4, 300, 1, si_min));
    new_specs.push_back(contender(0, local_index, 10 + local_index, 0, to, 0, 40, 4, 300, weight, si_min));
    names.push_back(name);
  endfunction

  function bit has_tier(service_e service);
    return service == SVC_NON_ASSURED || service == SVC_BEST_EFFORT;
  endfunction

  // Surplus is what a list gives above the base grant of a poll.
  function int unsigned surplus_in(sgn_alloc_spec spec, port_cfg_t cfg, bit [FRAME_W-1:0] frame);
    int unsigned bytes;
    bytes = bytes_in(list_of(0, frame), spec.local_index);
    if (polled_in(0, spec, frame)) begin
      if (bytes < base_grant(spec, cfg)) begin
        fail($sformatf("alloc %0d frame %0d: poll of %0d bytes, base grant %0d", spec.local_index, frame, bytes,
                       base_grant(spec, cfg)));
        return 0;
      end
      bytes -= base_grant(spec, cfg);
    end
    return bytes;
  endfunction

  function void check_case(sgn_alloc_spec old_spec, sgn_alloc_spec new_spec, string name, port_cfg_t cfg,
                           bit [FRAME_W-1:0] target);
    bit [FRAME_W-1:0] got_at[$];
    int unsigned earlier;

    // Surplus before the modify in the old type
    earlier = 0;
    for (bit [FRAME_W-1:0] frame = target - FRAME_W'(before_frames); frame != target; frame++)
      if (surplus_in(old_spec, cfg, frame) > 0) earlier++;
    if (has_tier(old_spec.ctx.service) && earlier == 0)
      fail($sformatf("%s: no surplus in the %0d frames before the modify", name, before_frames));
    if (!has_tier(old_spec.ctx.service) && earlier > 0)
      fail($sformatf("%s: surplus in %0d frames before the modify", name, earlier));

    // From the modify on, in the new type
    for (bit [FRAME_W-1:0] frame = target; frame != target + FRAME_W'(measured_frames); frame++)
      if (surplus_in(new_spec, cfg, frame) > 0) got_at.push_back(frame);
    if (!has_tier(new_spec.ctx.service)) begin
      if (got_at.size() > 0)
        fail($sformatf("%s: surplus in %0d frames after the modify, first %0d", name, got_at.size(), got_at[0]));
    end else if (new_spec.ctx.si_min == 1) begin
      if (got_at.size() != measured_frames)
        fail($sformatf("%s: surplus in %0d of the %0d frames from the modify in frame %0d", name, got_at.size(),
                       measured_frames, target));
    end else begin
      if (got_at.size() < 3)
        fail($sformatf("%s: surplus in %0d frames after the modify", name, got_at.size()));
      else if (int'(FRAME_W'(got_at[0] - target)) >= int'(new_spec.ctx.si_min))
        fail($sformatf("%s: first surplus in frame %0d, modify in frame %0d, SImin %0d", name, got_at[0], target,
                       new_spec.ctx.si_min));
      for (int unsigned i = 1; i < got_at.size(); i++)
        if (int'(FRAME_W'(got_at[i] - got_at[i-1])) != int'(new_spec.ctx.si_min))
          fail($sformatf("%s: surplus in frames %0d and %0d, SImin %0d", name, got_at[i-1], got_at[i],
                         new_spec.ctx.si_min));
    end
    $display("INFO: tier change %s: surplus in %0d of %0d frames before and %0d of %0d after", name, earlier,
             before_frames, got_at.size(), measured_frames);
  endfunction
endclass

// DISPATCH
function automatic sgn_test make_tier_test(string name, sgn_env env);
  case (name)
    "tier_change": begin
      sgn_test_tier_change chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
