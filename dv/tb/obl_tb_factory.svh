// Test names as given by +TEST

function automatic obl_tb_test obl_tb_make_test(string name);
  obl_tb_test_smoke                        smoke;
  obl_tb_test_random                       random;
  obl_tb_test_long_random                  long_random;
  obl_tb_test_reset_mid_traffic            reset_mid;
  obl_tb_test_reset_idle                   reset_idle;
  obl_tb_test_first_cycle_access           first_cycle;
  obl_tb_test_r2_same_group                r2;
  obl_tb_test_r5_store_behind_flush        r5;
  obl_tb_test_r8_reexec_miss               r8;
  obl_tb_test_misaligned                   misaligned;
  obl_tb_test_fence_litmus                 litmus;
  obl_tb_test_fence_race                   fence_race;
  obl_tb_test_fence_store_in_pipe          fence_store;
  obl_tb_test_invalidate_after_execute     invalidate;
  obl_tb_test_hit_latency                  hit;
  obl_tb_test_commit_throughput            throughput;
  obl_tb_test_sb_full                      sb_full;
  obl_tb_test_commit_throughput_reexec_all throughput_all;
  obl_tb_test_commit_throughput_reexec_5pct throughput_5pct;
  obl_tb_test_misspec_latency              misspec;
  obl_tb_test_r1_narrow                    r1;
  obl_tb_test_kernel                       kernel;
  obl_tb_test_bypass_direct_zero_cycle     zero_cycle;
  obl_tb_test_r1_narrow_bypass             r1_bypass;
  obl_tb_test_r3_extract_overwrite         r3;
  obl_tb_test_bypass_squashed_store        squashed_store;
  obl_tb_test_delayed_load                 delayed;
  obl_tb_test_atomics                      atomics;
  obl_tb_test_prediction_at_atomic         prediction_atomic;
  obl_tb_test_path_sensitive_bypass        path_sensitive;
  obl_tb_test_share_limit                  share_limit;
  obl_tb_test_misaligned_split             misaligned_split;
  obl_tb_test_ssn_wrap                     ssn_wrap;
  obl_tb_test_litmus_sb                    litmus_sb;
  obl_tb_test_litmus_mp                    litmus_mp;
  obl_tb_test_random_corner                random_corner;
  obl_tb_test_rename_throughput_warm       rename_warm;
  obl_tb_test_evt_wrap_wait                evt_wrap;
  obl_tb_test_split_store_log              split_log;
  obl_tb_test_sc_reservation               sc_reservation;
  obl_tb_test_merge_remote_write           merge_remote;
  obl_tb_test_stamp_set_pressure           stamp_pressure;
  obl_tb_test_bypass_younger_overlap       younger_overlap;
  obl_tb_test_delayed_fanout               delayed_fanout;
  obl_tb_test_recovery                     recovery;
  obl_tb_test_oldest_load_progress         progress;
  obl_tb_test_oldest_op_take_back          take_back;
  obl_tb_test_fault_cleared_at_commit      fault_cleared;
  obl_tb_test_narrow_store_wide_load       narrow_store;
  obl_tb_test_register_header              register_header;
  case (name)
    "smoke": begin smoke = new(); return smoke; end
    "random": begin random = new(); return random; end
    "long_random": begin long_random = new(); return long_random; end
    "reset_mid_traffic": begin reset_mid = new(); return reset_mid; end
    "reset_idle": begin reset_idle = new(); return reset_idle; end
    "first_cycle_access": begin first_cycle = new(); return first_cycle; end
    "r1_narrow_values": begin r1 = new(); return r1; end
    "r2_same_group_spill_fill": begin r2 = new(); return r2; end
    "r5_store_behind_flush": begin r5 = new(); return r5; end
    "r8_reexec_miss": begin r8 = new(); return r8; end
    "misaligned_random": begin misaligned = new(); return misaligned; end
    "fence_litmus": begin litmus = new(); return litmus; end
    "fence_same_address_race": begin fence_race = new("fence_same_address_race", 0); return fence_race; end
    "eviction_then_remote_write": begin fence_race = new("eviction_then_remote_write", 1); return fence_race; end
    "fence_store_in_pipe": begin fence_store = new(); return fence_store; end
    "invalidate_after_execute": begin invalidate = new(); return invalidate; end
    "hit_latency": begin hit = new(); return hit; end
    "commit_throughput": begin throughput = new(); return throughput; end
    "sb_full": begin sb_full = new(); return sb_full; end
    "commit_throughput_reexec_all": begin throughput_all = new(); return throughput_all; end
    "commit_throughput_reexec_5pct": begin throughput_5pct = new(); return throughput_5pct; end
    "misspec_latency": begin misspec = new(); return misspec; end
    "kernel": begin kernel = new(); return kernel; end
    "bypass_direct_zero_cycle": begin zero_cycle = new(); return zero_cycle; end
    "r1_narrow_bypass": begin r1_bypass = new(); return r1_bypass; end
    "r3_extract_overwrite": begin r3 = new(); return r3; end
    "bypass_squashed_store": begin squashed_store = new(); return squashed_store; end
    "delayed_load": begin delayed = new(); return delayed; end
    "atomics": begin atomics = new(); return atomics; end
    "prediction_at_atomic": begin prediction_atomic = new(); return prediction_atomic; end
    "path_sensitive_bypass": begin path_sensitive = new(); return path_sensitive; end
    "share_limit": begin share_limit = new(); return share_limit; end
    "misaligned_split": begin misaligned_split = new(); return misaligned_split; end
    "ssn_wrap": begin ssn_wrap = new(); return ssn_wrap; end
    "litmus_sb": begin litmus_sb = new(); return litmus_sb; end
    "litmus_mp": begin litmus_mp = new(); return litmus_mp; end
    "random_corner": begin random_corner = new(); return random_corner; end
    "rename_throughput_warm": begin rename_warm = new(); return rename_warm; end
    "evt_wrap_wait": begin evt_wrap = new("evt_wrap_wait", 1); return evt_wrap; end
    "evt_wrap_wait_no_write": begin evt_wrap = new("evt_wrap_wait_no_write", 0); return evt_wrap; end
    "split_store_log": begin split_log = new(); return split_log; end
    "sc_reservation": begin sc_reservation = new(); return sc_reservation; end
    "merge_remote_write": begin merge_remote = new(); return merge_remote; end
    "stamp_set_pressure": begin stamp_pressure = new(); return stamp_pressure; end
    "bypass_younger_overlap": begin younger_overlap = new(); return younger_overlap; end
    "delayed_fanout": begin delayed_fanout = new(); return delayed_fanout; end
    "recovery_pressure": begin recovery = new("recovery_pressure", 0); return recovery; end
    "recovery_back_to_back": begin recovery = new("recovery_back_to_back", 1); return recovery; end
    "oldest_load_progress": begin progress = new(); return progress; end
    "oldest_op_take_back": begin take_back = new(); return take_back; end
    "fault_cleared_at_commit": begin fault_cleared = new(); return fault_cleared; end
    "narrow_store_wide_load": begin narrow_store = new(); return narrow_store; end
    "register_header": begin register_header = new(); return register_header; end
    default: return null;
  endcase
endfunction
