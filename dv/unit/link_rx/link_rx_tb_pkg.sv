// Stimulus scripts and the beat-level reference model of one layer link.
package link_rx_tb_pkg;

  import eam_pkg::*;

  localparam int LATENCY = HDR_LATENCY;
  localparam int STUB_LIMIT = MAX_STUBS;

  // ==========================================================================
  // SCRIPT
  // ==========================================================================
  // One cycle of stimulus. The action answers a header, the abort is driven in
  // this cycle if the layer is then inside an event.
  typedef struct {
    bit valid;
    bit [1:0] user;
    bit last;
    bit [31:0] data;
    hdr_action_e action;
    int slot;
    bit abort;
  } cycle_item_t;

  typedef struct {
    bit valid;
    bit [15:0] id;
  } exp_req_t;

  typedef struct {
    bit valid;
    bit good;
    bit overlong;
  } exp_close_t;

  typedef struct {
    token_e kind;
    bit ends;
    int slot;
    bit [31:0] stub;
    int cycle;  // script cycle of the decision
  } exp_token_t;

  // Reflected CRC-32 as zlib computes it, one byte and one bit at a time
  function automatic bit [31:0] crc32_words(input bit [31:0] words[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        crc ^= 32'(words[w][8*byte_index+:8]);
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
        end
      end
    end
    return ~crc;
  endfunction

  // ==========================================================================
  // SCRIPT BUILDER
  // ==========================================================================
  class script_builder;
    cycle_item_t items[$];
    bit [31:0] frame_words[$];  // beats of the current frame that the CRC covers

    function void beat(input bit [1:0] user, input bit [31:0] data, input bit last = 0,
                       input hdr_action_e action = HDR_DROP, input int slot = 0);
      cycle_item_t item;
      item.valid  = 1;
      item.user   = user;
      item.data   = data;
      item.last   = last;
      item.action = action;
      item.slot   = slot;
      item.abort  = 0;
      items.push_back(item);
    endfunction

    function void idle(input int cycles = 1);
      cycle_item_t item;
      item = '{default: 0, action: HDR_DROP};
      repeat (cycles) items.push_back(item);
    endfunction

    // Abort request in a given cycle, padding the script with idle cycles if needed
    function void abort_at(input int cycle);
      while (items.size() <= cycle) idle();
      items[cycle].abort = 1;
    endfunction

    function int now();
      return items.size();
    endfunction

    function void header(input bit [15:0] id, input hdr_action_e action = HDR_ENTER,
                         input int slot = 0);
      beat(2'(BEAT_HEADER), {16'(id ^ 16'hA5A5), id}, 0, action, slot);
      frame_words.delete();
      frame_words.push_back(items[items.size()-1].data);
    endfunction

    // A header that the decider answers with action. Its upper half differs from the
    // frame's header, so the CRC tells which header started the frame.
    function void repeat_header(input bit [15:0] id, input hdr_action_e action = HDR_DUPLICATE,
                                input int slot = 0);
      beat(2'(BEAT_HEADER), {16'(id ^ 16'h5A5A), id}, 0, action, slot);
    endfunction

    // A beat of the current frame, covered by its CRC unless it is a bad beat
    function void framed(input bit [1:0] user, input bit [31:0] data, input bit last = 0,
                         input bit covered = 1);
      beat(user, data, last);
      if (covered) frame_words.push_back(data);
    endfunction

    function void trailer_crc(input bit last = 1, input bit [31:0] corrupt = 0);
      beat(2'(BEAT_CRC), crc32_words(frame_words) ^ corrupt, last);
    endfunction

    // A whole event. The CRC covers the beats sent, with the count as sent.
    function void event_beats(input bit [15:0] id, input int stubs, input int slot,
                              input hdr_action_e action = HDR_ENTER, input int count_delta = 0,
                              input bit crc_error = 0, input bit trailer = 1);
      bit [31:0] words[$];
      bit [31:0] word;
      header(id, action, slot);
      words.push_back(items[items.size()-1].data);
      for (int stub = 0; stub < stubs; stub++) begin
        word = $urandom();
        beat(2'(BEAT_STUB), word);
        words.push_back(word);
      end
      if (!trailer) return;
      word = 32'(stubs + count_delta) & 32'h0000_FFFF | 32'($urandom_range(3)) << 16;
      beat(2'(BEAT_COUNT), word);
      words.push_back(word);
      beat(2'(BEAT_CRC), crc32_words(words) ^ 32'(crc_error), 1);
    endfunction
  endclass

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  typedef enum int {
    M_IDLE,
    M_IN,
    M_DROP,
    M_LATE
  } mode_e;

  typedef enum int {
    F_OUTSIDE,
    F_STUBS,
    F_COUNTED
  } frame_e;

  class link_model;
    // Per cycle of the script
    exp_req_t req[];
    exp_close_t close[];
    bit close_crc_ok[];
    bit close_count_ok[];
    bit aborted[];
    hdr_action_e decided[];
    // In order: the tokens of the rules one by one, and as the link sends them
    exp_token_t plain[$];
    exp_token_t tokens[$];
    layer_strobes_t strobes[$];
    exp_token_t pending[$];  // tokens of the current cycle
    int merged_starts;
    int merged_stubs;

    mode_e mode;
    int slot;
    frame_e frame;
    int kept;
    bit overlong_counted;

    static function bit fits(input frame_e state, input bit [1:0] user, input bit last);
      case (user)
        2'(BEAT_STUB), 2'(BEAT_COUNT): return state == F_STUBS && !last;
        2'(BEAT_CRC): return state == F_COUNTED && last;
        default: return 1;
      endcase
    endfunction

    function void push_token(input token_e kind, input int token_slot, input bit [31:0] stub);
      exp_token_t token;
      token.kind  = kind;
      token.ends  = 0;
      token.slot  = token_slot;
      token.stub  = stub;
      token.cycle = 0;
      pending.push_back(token);
      plain.push_back(token);
    endfunction

    // One token a cycle: an END ahead of a START or behind a STUB rides on it as ends
    function void send_cycle(input int cycle);
      exp_token_t token;
      if (pending.size() == 0) return;
      if (pending.size() == 2 && pending[0].kind == TOKEN_END && pending[1].kind == TOKEN_START) begin
        token = pending[1];
        token.ends = 1;
        merged_starts++;
      end else if (pending.size() == 2 && pending[0].kind == TOKEN_STUB
                   && pending[1].kind == TOKEN_END) begin
        token = pending[0];
        token.ends = 1;
        merged_stubs++;
      end else begin
        if (pending.size() != 1)
          $error("the rules give %0d tokens in cycle %0d", pending.size(), cycle);
        token = pending[0];
      end
      token.cycle = cycle;
      tokens.push_back(token);
      pending.delete();
    endfunction

    // Replays the frame begun by the header in cycle start over the beats up to cycle
    // stop - 1, then judges the CRC or stub beat of cycle stop. Later headers are duplicates
    // and not part of the frame. A stub is flagged when it is the first past the cap.
    function void judge_frame(const ref cycle_item_t items[$], input int start, input int stop);
      bit [31:0] words[$];
      frame_e state = F_STUBS;
      int stubs = 0;
      bit bad = 0;
      bit count_ok = 0;
      bit crc_ok;
      words.push_back(items[start].data);
      for (int cycle = start + 1; cycle < stop; cycle++) begin
        if (!items[cycle].valid || items[cycle].user == 2'(BEAT_HEADER)) continue;
        if (items[cycle].user == 2'(BEAT_CRC)) begin
          if (fits(state, items[cycle].user, items[cycle].last)) state = F_OUTSIDE;
          else if (state != F_OUTSIDE) bad = 1;
        end else if (fits(state, items[cycle].user, items[cycle].last)) begin
          words.push_back(items[cycle].data);
          if (items[cycle].user == 2'(BEAT_STUB)) begin
            stubs++;
          end else begin
            state = F_COUNTED;
            count_ok = items[cycle].data[15:0] == 16'(stubs);
          end
        end else if (state != F_OUTSIDE) begin
          bad = 1;
        end
      end
      if (items[stop].user == 2'(BEAT_STUB)) begin
        if (fits(state, items[stop].user, items[stop].last) && stubs == STUB_LIMIT) begin
          close[stop] = '{valid: 0, good: 0, overlong: 1};
        end
        return;
      end
      crc_ok = crc32_words(words) == items[stop].data;
      if (state == F_COUNTED && items[stop].last) begin
        close[stop] = '{valid: 1, good: crc_ok && count_ok && !bad, overlong: 0};
        close_crc_ok[stop] = crc_ok;
        close_count_ok[stop] = count_ok;
      end
    endfunction

    // Arrival: header requests
    function void arrive(const ref cycle_item_t items[$], input int cycle);
      if (items[cycle].user == 2'(BEAT_HEADER)) begin
        req[cycle] = '{valid: 1, id: items[cycle].data[15:0]};
      end
    endfunction

    // A CRC or stub beat belongs to the frame of the newest header before it that was not a
    // duplicate, so it is judged once the headers ahead of it are decided. An abort
    // after that header's decision, up to the beat, has ended the frame. An abort in
    // the decision cycle acts ahead of the header.
    function void judge(const ref cycle_item_t items[$], input int cycle);
      int start = -1;
      for (int back = cycle - 1; back >= 0 && start < 0; back--) begin
        if (items[back].valid && items[back].user == 2'(BEAT_HEADER)
            && decided[back] != HDR_DUPLICATE) begin
          start = back;
        end
      end
      if (start < 0) return;
      for (int when = start + LATENCY + 1; when <= cycle; when++) begin
        if (aborted[when]) return;
      end
      judge_frame(items, start, cycle);
    endfunction

    // Decision point: membership, tokens and error classes
    function void decide(const ref cycle_item_t items[$], input int cycle);
      layer_strobes_t strobe = '0;
      hdr_action_e action;
      if (items[cycle].user == 2'(BEAT_HEADER)) begin
        action = items[cycle].action;
        if (action == HDR_DUPLICATE && mode != M_IN) action = HDR_DROP;
        decided[cycle] = action;
        if (action != HDR_DUPLICATE) begin
          if (mode == M_IN) begin
            push_token(TOKEN_END, slot, 0);
            strobe[CLS_MISSING_TRAILER] = 1;
          end
          if (action == HDR_ENTER) begin
            push_token(TOKEN_START, items[cycle].slot, 0);
            mode = M_IN;
            slot = items[cycle].slot;
          end else begin
            mode = M_DROP;
          end
          frame = F_STUBS;
          kept = 0;
          overlong_counted = 0;
        end
      end else begin
        case (mode)
          M_IDLE:  strobe[CLS_OUTSIDE_EVENT] = 1;
          M_LATE:  strobe[CLS_LATE_BEAT] = 1;
          M_IN: begin
            if (items[cycle].user == 2'(BEAT_CRC)) begin
              if (close[cycle].valid) begin
                push_token(TOKEN_END, slot, 0);
                strobe[CLS_CRC] = !close_crc_ok[cycle];
                strobe[CLS_COUNT] = !close_count_ok[cycle];
                mode = M_IDLE;
                frame = F_OUTSIDE;
              end else begin
                strobe[CLS_BAD_BEAT] = 1;
              end
            end else if (!fits(frame, items[cycle].user, items[cycle].last)) begin
              strobe[CLS_BAD_BEAT] = 1;
            end else if (items[cycle].user == 2'(BEAT_COUNT)) begin
              frame = F_COUNTED;
            end else if (kept < STUB_LIMIT) begin
              push_token(TOKEN_STUB, slot, items[cycle].data);
              kept++;
            end else if (!overlong_counted) begin
              strobe[CLS_OVERLONG] = 1;
              overlong_counted = 1;
            end
          end
          default: ;
        endcase
      end
      if (strobe != '0) strobes.push_back(strobe);
    endfunction

    // The abort of a cycle ends the event the layer is in
    function void abort_event(const ref cycle_item_t items[$], input int cycle);
      if (cycle < items.size() && items[cycle].abort && mode == M_IN) begin
        push_token(TOKEN_END, slot, 0);
        mode = M_LATE;
        frame = F_OUTSIDE;
        aborted[cycle] = 1;
      end
    endfunction

    // evt_mgr applies an abort ahead of the header rules of its cycle and after the trailers
    function void run(const ref cycle_item_t items[$]);
      int cycles = items.size();
      req = new[cycles];
      close = new[cycles];
      close_crc_ok = new[cycles];
      close_count_ok = new[cycles];
      aborted = new[cycles];
      decided = new[cycles];
      tokens.delete();
      plain.delete();
      pending.delete();
      merged_starts = 0;
      merged_stubs  = 0;
      strobes.delete();
      mode = M_IDLE;
      slot = 0;
      frame = F_OUTSIDE;
      kept = 0;
      overlong_counted = 0;
      foreach (decided[cycle]) decided[cycle] = HDR_DROP;
      for (int cycle = 0; cycle < cycles + LATENCY; cycle++) begin
        int decision = cycle - LATENCY;
        int judged = cycle - LATENCY + 1;
        bit header_decision = decision >= 0 && decision < cycles && items[decision].valid
            && items[decision].user == 2'(BEAT_HEADER);
        if (header_decision) begin
          abort_event(items, cycle);
        end
        if (decision >= 0 && decision < cycles && items[decision].valid) begin
          decide(items, decision);
        end
        if (!header_decision) begin
          abort_event(items, cycle);
        end
        send_cycle(cycle);
        if (cycle < cycles && items[cycle].valid) begin
          arrive(items, cycle);
        end
        if (judged >= 0 && judged < cycles && items[judged].valid
            && items[judged].user inside {2'(BEAT_CRC), 2'(BEAT_STUB)}) begin
          judge(items, judged);
        end
      end
    endfunction
  endclass

endpackage
