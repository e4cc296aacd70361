// ============================================================================
// tb_knobs.svh : random knobs of the random traffic test
// ============================================================================

class tb_knobs;
  rand int unsigned nodes;
  rand int unsigned max_chains;
  rand int unsigned packet_slack;
  rand int unsigned pattern_length;
  rand int unsigned patterns;
  rand int unsigned max_split;
  rand int unsigned idle_pct;
  rand int unsigned error_pct;
  rand int unsigned drop_pct;
  rand int unsigned compare_pct;
  rand int unsigned gap;
  int node_limit;
  int chain_limit;

  constraint ranges_c {
    nodes inside {[1 : node_limit]};
    max_chains inside {[1 : chain_limit]};
    packet_slack inside {[0 : 40]};
    pattern_length inside {[12 : 90]};
    patterns inside {[8 : 14]};
    max_split inside {[1 : 60]};
    idle_pct inside {[0 : 20]};
    error_pct inside {[0 : 12]};
    drop_pct inside {[0 : 6]};
    compare_pct inside {[0 : 100]};
    gap inside {[0 : 5]};
  }
endclass
