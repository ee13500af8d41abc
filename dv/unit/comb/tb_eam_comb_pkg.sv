// Events, road patterns and the combination model of the comb unit testbench.
package tb_eam_comb_pkg;

  import eam_pkg::*;

  localparam int POOL_COUNTS = 8;  // stub counts 1 to 8 in the pools of sized roads
  localparam int POOL_COPIES = 3;
  localparam int SINGLES = 16;  // one-stub superstrips per layer of sized roads
  localparam int PAIR_ELEVEN = 32;  // superstrip pairs of layer 2, 8 + 3 and 8 + 5 stubs
  localparam int PAIR_THIRTEEN = 34;
  localparam int PAIR_SIXTEEN = 36;
  localparam int SIZED_SPAN = 40;  // superstrips used per layer by a sized event

  // Road kinds of a sized event beside the sizes 1 to 16
  localparam int NO_COMBS = 0;  // layers 0 and 1 wildcards, unfittable
  localparam int TWO_LISTS = 17;  // 16 from two lists of eight on layer 2
  localparam int FOUR_BY_FOUR = 18;  // 16 from four stubs on each of layers 0 and 1

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  class comb_event;
    string name;
    int slot;
    int number;
    bit [2:0] majority;
    bit [LAYERS-1:0] dead;
    bit [LAYERS-1:0] invalid;
    int roads[$];
    int base;  // first superstrip of a sized event
    int stub_ss[LAYERS][$];
    coord_t stub_coord[LAYERS][$];

    // road beats
    int roads_per_beat[$];  // per beat, two where not given
    int beat_pause[int];  // cycles with the road valid low ahead of a beat
    bit trailing_last;  // the last beat carries no road

    // aborts, negative for none
    int abort_after;  // cycles after the first road beat is taken
    int abort_from_issue;  // cycles after the event is issued
    int abort_after_combs;  // combinations issued

    // expected
    comb_t expected[$];
    int unfittable;
    int truncated;
    bit road_comb_cap;
    bit comb_cap;

    // observed
    int start_cycle;
    int first_accept;
    int last_accept;
    int first_comb;
    bit last_held;  // the last road beat waited at the port
    int report_cycle;
    int issued;
    bit aborted;
    int abort_cycle;

    function new(string name, bit [2:0] majority);
      this.name = name;
      this.majority = majority;
      dead = '0;
      invalid = '0;
      base = 0;
      trailing_last = 1'b0;
      abort_after = -1;
      abort_from_issue = -1;
      abort_after_combs = -1;
      start_cycle = 0;
      first_accept = -1;
      last_accept = -1;
      first_comb = -1;
      last_held = 1'b0;
      report_cycle = -1;
      issued = 0;
      aborted = 1'b0;
      abort_cycle = -1;
    endfunction

    // Adds a stub unless its superstrip already holds the cap
    function int add_stub(int layer, int ss);
      int in_ss;
      in_ss = 0;
      for (int i = 0; i < stub_ss[layer].size(); i++) if (stub_ss[layer][i] == ss) in_ss++;
      if (in_ss >= SS_CAP || stub_ss[layer].size() >= MAX_STUBS) return 0;
      stub_ss[layer].push_back(ss);
      stub_coord[layer].push_back(coord_t'(($bits(coord_t))'($urandom)));
      return 1;
    endfunction

    function bit has_abort();
      return abort_after >= 0 || abort_from_issue >= 0 || abort_after_combs >= 0;
    endfunction

    // Road beats of the event, with the pause ahead of each
    function void make_beats(ref road_beat_t beats[$], ref int pauses[$]);
      int r;
      int b;
      beats.delete();
      pauses.delete();
      r = 0;
      b = 0;
      while (r < roads.size() || b == 0) begin
        road_beat_t beat;
        int take;
        take = b < roads_per_beat.size() ? roads_per_beat[b] : ROADS_PER_CYCLE;
        beat = '0;
        beat.slot = SLOT_W'(slot);
        for (int k = 0; k < take && r < roads.size(); k++) begin
          beat.valid[k] = 1'b1;
          beat.road[k].id = ROAD_ID_W'(roads[r]);
          beat.road[k].matched = '1;
          r++;
        end
        beat.last = r >= roads.size() && !trailing_last;
        beats.push_back(beat);
        pauses.push_back(beat_pause.exists(b) ? beat_pause[b] : 0);
        b++;
      end
      if (trailing_last) begin
        road_beat_t beat;
        beat = '0;
        beat.slot = SLOT_W'(slot);
        beat.last = 1'b1;
        beats.push_back(beat);
        pauses.push_back(beat_pause.exists(b) ? beat_pause[b] : 0);
      end
    endfunction
  endclass

  // ==========================================================================
  // PATTERNS, BUILDERS AND THE MODEL
  // ==========================================================================
  class comb_scenario;
    logic [PATTERN_W:0] pattern[int];
    int next_road;
    int ss_next;
    int patterns;

    function new(int patterns);
      this.patterns = patterns;
      next_road = 0;
      ss_next = 0;
    endfunction

    function void clear();
      pattern.delete();
      next_road = 0;
    endfunction

    function logic [PATTERN_W:0] make_pattern(int ss[LAYERS], int dc[LAYERS]);
      logic [PATTERN_W:0] word;
      word = '0;
      word[PATTERN_W] = 1'b1;
      for (int layer = 0; layer < LAYERS; layer++) begin
        word[layer*PATTERN_WORD_W+:PATTERN_WORD_W] = {DC_W'(dc[layer]), SS_W'(ss[layer])};
      end
      return word;
    endfunction

    function int add_road(comb_event e, int ss[LAYERS], int dc[LAYERS]);
      int id;
      id = next_road % patterns;
      next_road++;
      pattern[id] = make_pattern(ss, dc);
      e.roads.push_back(id);
      return id;
    endfunction

    // Usable stubs of a road on one layer: ascending superstrip, newest first
    function void usable_stubs(comb_event e, logic [PATTERN_W:0] word, int layer, ref int list[$]);
      int ss;
      int dc;
      int first;
      int width;
      list.delete();
      ss = int'(word[layer*PATTERN_WORD_W+:SS_W]);
      dc = int'(word[layer*PATTERN_WORD_W+SS_W+:DC_W]);
      if (e.dead[layer] || e.invalid[layer] || dc == 3) return;
      width = dc == 0 ? 1 : (dc == 1 ? 2 : 4);
      first = ss - (ss % width);
      for (int s = first; s < first + width; s++) begin
        for (int i = e.stub_ss[layer].size() - 1; i >= 0; i--) begin
          if (e.stub_ss[layer][i] == s) list.push_back(i);
        end
      end
    endfunction

    function void model(comb_event e, int comb_cap);
      int remaining;
      remaining = comb_cap;
      e.expected.delete();
      e.unfittable = 0;
      e.truncated = 0;
      e.road_comb_cap = 0;
      e.comb_cap = 0;
      foreach (e.roads[r]) begin
        int list[LAYERS][$];
        int count[LAYERS];
        int missing;
        int missing_layer;
        longint full;
        longint total;
        int wanted;
        int grant;
        missing = 0;
        missing_layer = -1;
        full = 1;
        for (int layer = 0; layer < LAYERS; layer++) begin
          usable_stubs(e, pattern[e.roads[r]], layer, list[layer]);
          count[layer] = list[layer].size();
          if (count[layer] == 0) begin
            missing++;
            missing_layer = layer;
          end else begin
            full *= count[layer];
          end
        end
        if (missing >= 2) begin
          e.unfittable++;
          continue;
        end
        total = full;
        if (missing == 0 && int'(e.majority) < LAYERS) begin
          for (int layer = 0; layer < LAYERS; layer++) total += full / longint'(count[layer]);
        end
        if (total > longint'(ROAD_COMB_CAP)) begin
          e.truncated++;
          e.road_comb_cap = 1;
        end
        wanted = total > longint'(ROAD_COMB_CAP) ? ROAD_COMB_CAP : int'(total);
        grant  = wanted > remaining ? remaining : wanted;
        if (grant < wanted) e.comb_cap = 1;
        remaining -= grant;
        for (int k = 0; k < grant; k++) begin
          comb_t c;
          int rest;
          int left;
          c = '0;
          c.slot = SLOT_W'(e.slot);
          c.road = ROAD_ID_W'(e.roads[r]);
          c.index = COMB_IDX_W'(k);
          left = -1;
          rest = k;
          if (longint'(k) >= full) begin
            rest = k - int'(full);
            for (int layer = 0; layer < LAYERS; layer++) begin
              int block;
              block = int'(full / longint'(count[layer]));
              if (rest < block) begin
                left = layer;
                break;
              end
              rest -= block;
            end
          end
          for (int layer = LAYERS - 1; layer >= 0; layer--) begin
            if (count[layer] != 0 && layer != left) begin
              int digit;
              digit = rest % count[layer];
              rest = rest / count[layer];
              c.present[layer] = 1'b1;
              c.stub[layer] = STUB_IDX_W'(list[layer][digit]);
              c.coord[layer] = e.stub_coord[layer][list[layer][digit]];
            end
          end
          if (left >= 0) begin
            c.left_out = 1'b1;
            c.set = SET_W'(1 + left);
          end else begin
            c.set = missing == 0 ? '0 : SET_W'(1 + missing_layer);
          end
          e.expected.push_back(c);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Directed roads
    // ------------------------------------------------------------------------
    function int fresh_ss();
      int ss;
      ss = ss_next;
      ss_next = (ss_next + 4) % SUPERSTRIPS;
      return ss;
    endfunction

    function void fill_layer(comb_event e, int layer, int ss, int stubs, int width);
      int placed;
      placed = 0;
      for (int n = 0; n < 64 && placed < stubs; n++) begin
        placed += e.add_stub(layer, ss - (ss % width) + (n % width));
      end
    endfunction

    // A road with its own superstrips and the given stubs per layer
    function void simple_road(comb_event e, int counts[LAYERS], int dc[LAYERS]);
      int ss[LAYERS];
      for (int layer = 0; layer < LAYERS; layer++) begin
        int width;
        width = dc[layer] == 0 ? 1 : (dc[layer] == 1 ? 2 : 4);
        ss[layer] = fresh_ss() + (dc[layer] == 0 ? $urandom % 4 : 0);
        if (dc[layer] != 3) fill_layer(e, layer, ss[layer], counts[layer], width);
      end
      void'(add_road(e, ss, dc));
    endfunction

    // A heavy road of 16 then six light roads, 23 times, at majority 6
    function comb_event heavy_light(string name);
      comb_event e;
      int heavy_ss[LAYERS];
      int light_ss[LAYERS];
      e = new(name, 3'd6);
      for (int layer = 0; layer < LAYERS; layer++) begin
        heavy_ss[layer] = 4 * layer;
        light_ss[layer] = 512 + 4 * layer;
      end
      for (int n = 0; n < 16; n++) void'(e.add_stub(0, heavy_ss[0] + n % 2));
      for (int layer = 1; layer < LAYERS; layer++) void'(e.add_stub(layer, heavy_ss[layer]));
      for (int layer = 0; layer < LAYERS; layer++) void'(e.add_stub(layer, light_ss[layer]));
      for (int group = 0; group < 23; group++) begin
        void'(add_road(e, heavy_ss, '{1, 0, 0, 0, 0, 0}));
        for (int light = 0; light < 6; light++) void'(add_road(e, light_ss, '{0, 0, 0, 0, 0, 0}));
      end
      return e;
    endfunction

    // 239 single-combination roads, then 17 roads of 16
    function comb_event light_heavy(string name);
      comb_event e;
      int heavy_ss[LAYERS];
      int light_ss[LAYERS];
      e = new(name, 3'd6);
      for (int layer = 0; layer < LAYERS; layer++) begin
        heavy_ss[layer] = 4 * layer;
        light_ss[layer] = 512 + 4 * layer;
      end
      for (int n = 0; n < 16; n++) void'(e.add_stub(5, heavy_ss[5] + n % 2));
      for (int layer = 0; layer < LAYERS - 1; layer++) void'(e.add_stub(layer, heavy_ss[layer]));
      for (int layer = 0; layer < LAYERS; layer++) void'(e.add_stub(layer, light_ss[layer]));
      for (int r = 0; r < 239; r++) void'(add_road(e, light_ss, '{0, 0, 0, 0, 0, 0}));
      for (int r = 0; r < 17; r++) void'(add_road(e, heavy_ss, '{0, 0, 0, 0, 0, 1}));
      return e;
    endfunction

    // Random roads over clustered stubs, with every don't-care code
    function comb_event random_event(string name);
      comb_event e;
      int base;
      int roads;
      e = new(name, 3'($urandom_range(4, 6)));
      if ($urandom % 4 == 0) e.dead[$urandom%LAYERS] = 1'b1;
      if ($urandom % 4 == 0) e.invalid[$urandom%LAYERS] = 1'b1;
      base = 4 * ($urandom % 200);
      for (int layer = 0; layer < LAYERS; layer++) begin
        int stubs;
        stubs = $urandom_range(0, 40);
        for (int n = 0; n < stubs; n++) void'(e.add_stub(layer, base + $urandom % 24));
      end
      roads = $urandom_range(0, 120);
      for (int r = 0; r < roads; r++) begin
        int ss[LAYERS];
        int dc[LAYERS];
        for (int layer = 0; layer < LAYERS; layer++) begin
          ss[layer] = base + $urandom % 24;
          dc[layer] = $urandom % 10 < 6 ? 0 : ($urandom % 10 < 8 ? 1 : ($urandom % 4 == 0 ? 3 : 2));
        end
        next_road += $urandom % 3;
        void'(add_road(e, ss, dc));
      end
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // Roads of a given size
    // ------------------------------------------------------------------------
    // Stubs of sized roads at majority 6. Layers 0 and 1 hold superstrips of 1 to 8 stubs, three
    // of each, and layer 2 superstrip pairs of 8 + 3, 8 + 5 and 8 + 8 stubs for the sizes 11 and
    // 13 and the roads of two lists. Every layer also has one-stub superstrips.
    function comb_event sized_stubs(string name, int base);
      comb_event e;
      e = new(name, 3'd6);
      e.base = base;
      for (int layer = 0; layer < 2; layer++) begin
        for (int count = 1; count <= POOL_COUNTS; count++) begin
          for (int copy = 0; copy < POOL_COPIES; copy++) begin
            for (int n = 0; n < count; n++) begin
              void'(e.add_stub(layer, base + (count - 1) * POOL_COPIES + copy));
            end
          end
        end
      end
      for (int layer = 2; layer < LAYERS; layer++) begin
        for (int s = 0; s < SINGLES; s++) void'(e.add_stub(layer, base + s));
      end
      for (int n = 0; n < 8; n++) void'(e.add_stub(2, base + PAIR_ELEVEN));
      for (int n = 0; n < 3; n++) void'(e.add_stub(2, base + PAIR_ELEVEN + 1));
      for (int n = 0; n < 8; n++) void'(e.add_stub(2, base + PAIR_THIRTEEN));
      for (int n = 0; n < 5; n++) void'(e.add_stub(2, base + PAIR_THIRTEEN + 1));
      for (int n = 0; n < 8; n++) void'(e.add_stub(2, base + PAIR_SIXTEEN));
      for (int n = 0; n < 8; n++) void'(e.add_stub(2, base + PAIR_SIXTEEN + 1));
      return e;
    endfunction

    // Roads of the given sizes (1 to 16 combinations) or kinds. A size other than 11 and 13 is
    // the product of one stub count on layer 0 and one on layer 1. With one_list every road of 8
    // takes the same superstrip of 8 stubs on layer 0.
    function comb_event sized_event(string name, int sizes[$], bit one_list);
      comb_event e;
      int base;
      base = 4 * ($urandom % ((SUPERSTRIPS - SIZED_SPAN) / 4));
      e = sized_stubs(name, base);
      foreach (sizes[r]) begin
        int ss[LAYERS];
        int dc[LAYERS];
        int first;
        int second;
        int size;
        int factors[$];
        size = sizes[r];
        dc   = '{0, 0, 0, 0, 0, 0};
        for (int layer = 2; layer < LAYERS; layer++) ss[layer] = base + $urandom % SINGLES;
        first = 1;
        case (size)
          NO_COMBS: begin
            dc[0] = 3;
            dc[1] = 3;
          end
          11, 13: begin
            ss[2] = base + (size == 11 ? PAIR_ELEVEN : PAIR_THIRTEEN);
            dc[2] = 1;
          end
          TWO_LISTS: begin
            ss[2] = base + PAIR_SIXTEEN + $urandom % 2;
            dc[2] = 1;
          end
          FOUR_BY_FOUR: first = 4;
          default: begin
            if (one_list && size == 8) begin
              first = 8;
            end else begin
              for (int count = 1; count <= POOL_COUNTS; count++) begin
                if (size % count == 0 && size / count <= POOL_COUNTS) factors.push_back(count);
              end
              first = factors[$urandom%factors.size()];
            end
          end
        endcase
        second = size == FOUR_BY_FOUR ? 4 : (size > 16 || size == 11 || size == 13 ? 1 : size / first);
        if (size == NO_COMBS) second = 1;
        ss[0] = base + (first - 1) * POOL_COPIES + (one_list && first == 8 ? 0 : $urandom % POOL_COPIES);
        ss[1] = base + (second - 1) * POOL_COPIES + $urandom % POOL_COPIES;
        void'(add_road(e, ss, dc));
      end
      return e;
    endfunction

    // The roads of a sized event again, over fresh stubs in the same superstrips
    function comb_event sized_again(string name, comb_event first);
      comb_event e;
      e = sized_stubs(name, first.base);
      e.majority = first.majority;
      e.roads = first.roads;
      return e;
    endfunction

    // Road sizes that reach the event's cap, or the road cap first when roads are small
    function void sizes_at_cap(ref int sizes[$], input int comb_cap);
      int top;
      int total;
      int past;
      sizes.delete();
      case ($urandom % 6)
        0: top = 1;
        1: top = 3;
        2: top = 5;
        3: top = 9;
        4: top = 16;
        default: top = 0;
      endcase
      past  = $urandom_range(0, 24);
      total = 0;
      while (total < comb_cap + past && sizes.size() < ROAD_CAP) begin
        int size;
        size = top == 0 ? ($urandom % 4 == 0 ? 16 : $urandom_range(1, 3)) : $urandom_range(1, top);
        sizes.push_back(size);
        total += size;
      end
    endfunction
  endclass

endpackage
