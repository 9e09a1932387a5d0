package sbk_bank_tb_order_pkg;
  import sbk_pkg::*;

  // the five ports, the engine input and the fill passes can be refused a resource
  localparam int unsigned ORDER_SOURCES = int'(SRC_FILL) + 1;

  typedef enum int {
    WAIT_NONE,
    WAIT_MSHR,
    WAIT_QUOTA,
    WAIT_EB,
    WAIT_SUSPENDED
  } wait_class_e;

  // The wait order of one bank as the interface specification describes it, kept from the
  // outcomes at D alone. A source joins as the youngest on its first refusal for an MSHR, a quota
  // unit or a buffer entry, keeps its age while its wait changes between them or turns into a wait
  // for its own line, and leaves when it is accepted.
  class order_ref;
    wait_class_e     kind      [ORDER_SOURCES];
    int              part      [ORDER_SOURCES];
    longint unsigned joined    [ORDER_SOURCES];
    longint unsigned next_stamp;

    // quota of each partition possibly and surely free, set by the bank model every cycle
    bit              quota_may [MAX_PARTS];
    bit              quota_must[MAX_PARTS];

    // statistics
    int unsigned     joins;
    int unsigned     most_waiting;
    int unsigned     hidden_refusals[8];

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < ORDER_SOURCES; s++) begin
        kind[s] = WAIT_NONE;
        part[s] = 0;
        joined[s] = 0;
      end
      for (int p = 0; p < MAX_PARTS; p++) begin
        quota_may[p] = 1;
        quota_must[p] = 0;
      end
      next_stamp = 1;
    endfunction

    function bit waits(int s, wait_class_e k);
      return s >= 0 && s < ORDER_SOURCES && kind[s] == k;
    endfunction

    function bit older(int a, int b);
      return joined[a] < joined[b];
    endfunction

    function int oldest(wait_class_e k, int p);
      int best;
      best = -1;
      for (int s = 0; s < ORDER_SOURCES; s++) begin
        if (kind[s] != k || (k == WAIT_QUOTA && part[s] != p)) continue;
        if (best < 0 || older(s, best)) best = s;
      end
      return best;
    endfunction

    // first of the quota order of partition p, -1 when it is empty
    function int quota_first(int p);
      return oldest(WAIT_QUOTA, p);
    endfunction

    // first of the buffer order, -1 when it is empty
    function int eb_first();
      return oldest(WAIT_EB, 0);
    endfunction

    // membership of the MSHR order: 2 surely, 1 possibly, 0 not
    function int mshr_member(int s);
      if (kind[s] == WAIT_MSHR) return 2;
      if (kind[s] != WAIT_QUOTA || quota_first(part[s]) != s) return 0;
      if (quota_must[part[s]]) return 2;
      return quota_may[part[s]] ? 1 : 0;
    endfunction

    // Sources that can be first of the MSHR order, oldest first. The walk stops at the first sure
    // member, so the order is surely not empty when the last one listed is sure.
    function void mshr_firsts(output int firsts[$], output bit surely_taken);
      int by_age[$];
      firsts.delete();
      surely_taken = 0;
      for (int s = 0; s < ORDER_SOURCES; s++) begin
        int at;
        if (mshr_member(s) == 0) continue;
        at = by_age.size();
        for (int i = by_age.size() - 1; i >= 0; i--) if (older(s, by_age[i])) at = i;
        by_age.insert(at, s);
      end
      foreach (by_age[i]) begin
        firsts.push_back(by_age[i]);
        if (mshr_member(by_age[i]) == 2) begin
          surely_taken = 1;
          break;
        end
      end
    endfunction

    // MSHRs hidden from source s at D: possibly (some other source can be first) and surely
    // (some other source is first whatever the unknown quota levels are)
    function bit mshr_hidden_may(int s);
      int firsts[$];
      bit taken;
      mshr_firsts(firsts, taken);
      foreach (firsts[i]) if (firsts[i] != s) return 1;
      return 0;
    endfunction

    function bit mshr_hidden_must(int s);
      int firsts[$];
      bit taken;
      mshr_firsts(firsts, taken);
      if (!taken) return 0;
      foreach (firsts[i]) if (firsts[i] == s) return 0;
      return 1;
    endfunction

    function bit quota_hidden(int s, int p);
      int first;
      first = quota_first(p);
      return first >= 0 && first != s;
    endfunction

    function bit eb_hidden(int s);
      int first;
      first = eb_first();
      return first >= 0 && first != s;
    endfunction

    // Sources held back behind an older one, possibly and surely. A suspended wait holds nothing
    // back. The first of a quota order whose quota is free may be held back while the MSHRs are
    // hidden from it, which the specification leaves open, so it is never required.
    function logic [NUM_SOURCES-1:0] behind(bit surely);
      logic [NUM_SOURCES-1:0] b;
      b = '0;
      for (int s = 0; s < ORDER_SOURCES; s++) begin
        case (kind[s])
          WAIT_EB: b[s] = eb_first() != s;
          WAIT_MSHR: b[s] = surely ? mshr_hidden_must(s) : mshr_hidden_may(s);
          WAIT_QUOTA: begin
            if (quota_first(part[s]) != s) b[s] = 1'b1;
            else b[s] = !surely && mshr_member(s) != 0 && mshr_hidden_may(s);
          end
          default: b[s] = 1'b0;
        endcase
      end
      return b;
    endfunction

    function int unsigned waiting();
      int unsigned n;
      n = 0;
      for (int s = 0; s < ORDER_SOURCES; s++) if (kind[s] != WAIT_NONE) n++;
      return n;
    endfunction

    // outcome of source s at D, with the partition of its request
    function void decide(int s, bit accept, reason_e reason, int p);
      if (s < 0 || s >= ORDER_SOURCES) return;
      if (accept) begin
        kind[s] = WAIT_NONE;
        return;
      end
      if (reason inside {RSN_MSHR_FULL, RSN_QUOTA, RSN_EB_FULL}) begin
        if (kind[s] == WAIT_NONE) begin
          joined[s] = next_stamp++;
          joins++;
        end
        kind[s] = (reason == RSN_MSHR_FULL) ? WAIT_MSHR : (reason == RSN_QUOTA) ? WAIT_QUOTA : WAIT_EB;
        part[s] = p;
        if (waiting() > most_waiting) most_waiting = waiting();
      end else if (kind[s] != WAIT_NONE) begin
        kind[s] = WAIT_SUSPENDED;
      end
    endfunction

    function string describe();
      string txt;
      txt = "";
      for (int s = 0; s < ORDER_SOURCES; s++) begin
        if (kind[s] == WAIT_NONE) continue;
        txt = {txt, $sformatf(" %0d:%s/p%0d/#%0d", s, kind[s] == WAIT_MSHR ? "mshr" : kind[s] == WAIT_QUOTA ? "quota" :
                                kind[s] == WAIT_EB ? "eb" : "line", part[s], joined[s])};
      end
      return (txt == "") ? " empty" : txt;
    endfunction
  endclass

endpackage
