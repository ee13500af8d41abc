// Directed and random scripts for the layer link test.
package link_rx_tb_stim;

  import eam_pkg::*;
  import link_rx_tb_pkg::*;

  typedef struct {
    bit [1:0] user;
    bit [31:0] data;
    bit last;
  } raw_beat_t;

  // ==========================================================================
  // DIRECTED SEQUENCES
  // ==========================================================================
  // Good events, an empty event, back-to-back events and an idle gap
  function automatic void good_events(script_builder script);
    script.event_beats(16'd10, 5, 0);
    script.idle(4);
    script.event_beats(16'd11, 0, 1);
    script.event_beats(16'd12, 3, 2);
    script.event_beats(16'd13, 0, 3);
    script.event_beats(16'd14, 1, 4);
    script.idle(2);
  endfunction

  // Each framing error on its own, with trailers whose count and CRC are right
  function automatic void bad_beats(script_builder script);
    // Stub after the count
    script.header(16'd20, HDR_ENTER, 5);
    script.framed(2'(BEAT_STUB), 32'h1111_0001);
    script.framed(2'(BEAT_COUNT), 32'd1);
    script.framed(2'(BEAT_STUB), 32'h1111_0002, 0, 0);
    script.trailer_crc();
    // CRC without a count, then a second count
    script.header(16'd21, HDR_ENTER, 6);
    script.framed(2'(BEAT_STUB), 32'h2222_0001);
    script.framed(2'(BEAT_CRC), 32'h0, 1, 0);
    script.framed(2'(BEAT_COUNT), 32'd1);
    script.framed(2'(BEAT_COUNT), 32'd1, 0, 0);
    script.trailer_crc();
    // TLAST on a stub and on a count, CRC without TLAST
    script.header(16'd22, HDR_ENTER, 7);
    script.framed(2'(BEAT_STUB), 32'h3333_0001, 1, 0);
    script.framed(2'(BEAT_STUB), 32'h3333_0002);
    script.framed(2'(BEAT_COUNT), 32'd1, 1, 0);
    script.framed(2'(BEAT_COUNT), 32'd1);
    script.trailer_crc(0);
    script.trailer_crc();
    // Reference: the same event without faults
    script.header(16'd23, HDR_ENTER, 0);
    script.framed(2'(BEAT_STUB), 32'h3333_0002);
    script.framed(2'(BEAT_COUNT), 32'd1);
    script.trailer_crc();
    // Beats outside an event
    script.beat(2'(BEAT_STUB), 32'h4444_0001);
    script.beat(2'(BEAT_COUNT), 32'd0);
    script.beat(2'(BEAT_CRC), 32'h0, 1);
    script.idle(2);
    script.beat(2'(BEAT_STUB), 32'h5555_0001, 1);
  endfunction

  // Headers that enter one slot after another with no trailer, one per cycle, the
  // last one aborted in its decision cycle
  function automatic void enter_burst(script_builder script);
    for (int slot = 0; slot < SLOTS; slot++) begin
      script.header(16'(70 + slot), HDR_ENTER, slot);
    end
    script.abort_at(script.now() - 1 + LATENCY);
    for (int slot = 0; slot < SLOTS; slot++) begin
      script.header(16'(80 + slot), HDR_ENTER, slot);
      script.beat(2'(BEAT_STUB), 32'(slot));
    end
    script.event_beats(16'd90, 2, 0);
  endfunction

  // CRC and count errors alone and in pairs, with and without a bad beat
  function automatic void trailer_errors(script_builder script);
    script.event_beats(16'd30, 4, 0, HDR_ENTER, 0, 1);
    script.event_beats(16'd31, 4, 1, HDR_ENTER, 1, 0);
    script.event_beats(16'd32, 4, 2, HDR_ENTER, -1, 1);
    script.event_beats(16'd33, 0, 3, HDR_ENTER, 2, 0);
    script.header(16'd34, HDR_ENTER, 4);
    script.beat(2'(BEAT_COUNT), 32'd0, 1);
    script.beat(2'(BEAT_COUNT), 32'd0);
    script.beat(2'(BEAT_CRC), 32'hDEAD_BEEF, 1);
  endfunction

  // Missing trailers, duplicates, drops and aborts
  function automatic void header_cases(script_builder script);
    int mark;
    bit [31:0] words[$];
    // A header ends the event without its trailer
    script.event_beats(16'd40, 3, 0, HDR_ENTER, 0, 0, 0);
    script.event_beats(16'd41, 2, 1);
    // Duplicate header inside an event, far from the trailer
    script.header(16'd42, HDR_ENTER, 2);
    words.push_back(script.items[script.now()-1].data);
    script.beat(2'(BEAT_STUB), 32'h4242_0001);
    words.push_back(32'h4242_0001);
    script.header(16'd42, HDR_DUPLICATE);
    for (int stub = 2; stub <= 4; stub++) begin
      script.beat(2'(BEAT_STUB), 32'h4242_0000 | 32'(stub));
      words.push_back(32'h4242_0000 | 32'(stub));
    end
    script.beat(2'(BEAT_COUNT), 32'd4);
    words.push_back(32'd4);
    script.beat(2'(BEAT_CRC), crc32_words(words), 1);
    // Duplicate header right before the trailer
    script.event_beats(16'd43, 2, 3, HDR_ENTER, 0, 0, 0);
    script.header(16'd43, HDR_DUPLICATE);
    script.beat(2'(BEAT_COUNT), 32'd2);
    script.beat(2'(BEAT_CRC), 32'h0, 1);
    // Dropped header inside an event, its beats and the ones after are dropped
    script.event_beats(16'd44, 2, 4, HDR_ENTER, 0, 0, 0);
    script.event_beats(16'd45, 3, 0, HDR_DROP);
    script.beat(2'(BEAT_STUB), 32'h4545_0001);
    script.event_beats(16'd46, 0, 5, HDR_DROP);
    // Abort inside an event, late beats, then the next event
    script.event_beats(16'd47, 3, 6, HDR_ENTER, 0, 0, 0);
    mark = script.now();
    script.beat(2'(BEAT_STUB), 32'h4747_0001);
    script.beat(2'(BEAT_STUB), 32'h4747_0002);
    script.beat(2'(BEAT_COUNT), 32'd5);
    script.beat(2'(BEAT_CRC), 32'h0, 1);
    script.beat(2'(BEAT_STUB), 32'h4747_0003);
    script.abort_at(mark + 1);
    script.event_beats(16'd48, 2, 7);
    // Abort in the cycle of a header decision that enters
    mark = script.now();
    script.event_beats(16'd49, 4, 0);
    script.abort_at(mark + LATENCY);
    script.idle(3);
    // Abort in the cycle of a trailer decision and of a header decision that leaves
    mark = script.now();
    script.event_beats(16'd50, 1, 1);
    script.abort_at(mark + 3 + LATENCY);
    mark = script.now();
    script.event_beats(16'd51, 1, 2, HDR_ENTER, 0, 0, 0);
    script.event_beats(16'd52, 1, 3);
    script.abort_at(mark + 2 + LATENCY);
    // Abort in the decision cycle of a header that enters while inside an event. The abort
    // ends the old event, so no trailer is missing, and the new event keeps its stubs and
    // its good trailer.
    script.event_beats(16'd56, 2, 6, HDR_ENTER, 0, 0, 0);
    mark = script.now();
    script.event_beats(16'd57, 3, 7);
    script.abort_at(mark + LATENCY);
    script.idle(3);
    // The same with a header that is dropped
    script.event_beats(16'd58, 2, 0, HDR_ENTER, 0, 0, 0);
    mark = script.now();
    script.event_beats(16'd59, 1, 0, HDR_DROP);
    script.abort_at(mark + LATENCY);
    script.idle(3);
    // Two headers in a row while inside, then headers one cycle apart
    script.event_beats(16'd53, 1, 4, HDR_ENTER, 0, 0, 0);
    script.header(16'd54, HDR_DUPLICATE);
    script.header(16'd55, HDR_ENTER, 5);
    script.header(16'd55, HDR_DUPLICATE);
    script.beat(2'(BEAT_COUNT), 32'd0);
    script.beat(2'(BEAT_CRC), 32'h0, 1);
    script.idle(4);
  endfunction

  // Trailers that arrive while the headers ahead of them are still undecided
  function automatic void trailer_window(script_builder script);
    bit [31:0] words[$];
    int mark;

    // Duplicates two beats and one beat before the CRC, and both
    script.header(16'd120, HDR_ENTER, 0);
    script.repeat_header(16'd120);
    script.framed(2'(BEAT_COUNT), 32'd0);
    script.trailer_crc();
    script.header(16'd121, HDR_ENTER, 1);
    script.framed(2'(BEAT_STUB), 32'h7979_0001);
    script.framed(2'(BEAT_COUNT), 32'd1);
    script.repeat_header(16'd121);
    script.trailer_crc();
    script.header(16'd122, HDR_ENTER, 2);
    script.framed(2'(BEAT_COUNT), 32'd0);
    script.repeat_header(16'd122);
    script.repeat_header(16'd122);
    script.trailer_crc();

    // A header that enters two beats before the CRC starts the frame it closes
    script.header(16'd123, HDR_ENTER, 3);
    script.framed(2'(BEAT_STUB), 32'h7b7b_0001);
    script.framed(2'(BEAT_COUNT), 32'd1);
    script.header(16'd124, HDR_ENTER, 4);
    script.framed(2'(BEAT_COUNT), 32'd0);
    script.trailer_crc();

    // A header that enters or drops right before the CRC makes it a bad beat
    script.header(16'd125, HDR_ENTER, 5);
    script.framed(2'(BEAT_COUNT), 32'd0);
    words = script.frame_words;
    script.header(16'd126, HDR_ENTER, 6);
    script.beat(2'(BEAT_CRC), crc32_words(words), 1);
    script.framed(2'(BEAT_COUNT), 32'd0);
    script.trailer_crc();
    script.header(16'd127, HDR_ENTER, 7);
    script.framed(2'(BEAT_COUNT), 32'd0);
    script.repeat_header(16'd127, HDR_DROP);
    script.trailer_crc();

    // A duplicate and an entering header in the window, in both orders
    script.header(16'd128, HDR_ENTER, 0);
    script.framed(2'(BEAT_COUNT), 32'd0);
    words = script.frame_words;
    script.repeat_header(16'd128);
    script.header(16'd129, HDR_ENTER, 1);
    script.beat(2'(BEAT_CRC), crc32_words(words), 1);
    script.framed(2'(BEAT_COUNT), 32'd0);
    script.trailer_crc();
    script.header(16'd130, HDR_ENTER, 2);
    script.framed(2'(BEAT_COUNT), 32'd0);
    words = script.frame_words;
    script.header(16'd131, HDR_ENTER, 3);
    script.repeat_header(16'd131);
    script.beat(2'(BEAT_CRC), crc32_words(words), 1);
    script.framed(2'(BEAT_COUNT), 32'd0);
    script.trailer_crc();
    script.idle(2);

    // Aborts after the header, the count and the duplicate
    for (int offset = LATENCY; offset < LATENCY + 3; offset++) begin
      mark = script.now();
      script.header(16'(132 + offset), HDR_ENTER, 4);
      script.framed(2'(BEAT_COUNT), 32'd0);
      script.repeat_header(16'(132 + offset));
      script.trailer_crc();
      script.abort_at(mark + offset);
      script.idle(2);
    end

    // Aborts around a header that enters two beats before the CRC
    for (int offset = LATENCY; offset < LATENCY + 3; offset++) begin
      mark = script.now();
      script.header(16'(140 + offset), HDR_ENTER, 5);
      script.framed(2'(BEAT_COUNT), 32'd0);
      script.header(16'(150 + offset), HDR_ENTER, 6);
      script.framed(2'(BEAT_COUNT), 32'd0);
      script.trailer_crc();
      script.abort_at(mark + offset + 1);
      script.idle(2);
    end
    script.idle(4);
  endfunction

  // 130 stubs: 128 kept, one overlong count, the trailer still good
  function automatic void overlong(script_builder script);
    script.event_beats(16'd60, 130, 0);
    script.event_beats(16'd61, 129, 1, HDR_ENTER, 1, 0);
    script.event_beats(16'd62, 128, 2);
    script.event_beats(16'd63, 131, 3, HDR_ENTER, 0, 0, 0);
    script.event_beats(16'd64, 1, 4);
  endfunction

  // Overlong frames that end without their trailer: by an abort (the input deadline or a
  // flush), by a header that enters the next event and by a refused header. The flag must
  // leave with the 129th stub each time, and a duplicate header just ahead of that stub keeps
  // the frame.
  function automatic void overlong_cut(script_builder script);
    int mark;
    script.event_beats(16'd70, 140, 0, HDR_ENTER, 0, 0, 0);
    script.abort_at(script.now());
    script.framed(2'(BEAT_STUB), 32'h7000_0001);
    script.framed(2'(BEAT_COUNT), 32'd141);
    script.trailer_crc();
    script.idle(3);

    script.event_beats(16'd71, 129, 1, HDR_ENTER, 0, 0, 0);
    script.event_beats(16'd72, 130, 2, HDR_ENTER, 0, 0, 0);
    script.event_beats(16'd73, 200, 3, HDR_DROP, 0, 0, 0);
    script.idle(2);

    script.event_beats(16'd74, 128, 4, HDR_ENTER, 0, 0, 0);
    script.repeat_header(16'd74);
    mark = script.now();
    script.framed(2'(BEAT_STUB), 32'h7400_0001);
    script.abort_at(mark + LATENCY);
    script.idle(4);

    script.event_beats(16'd75, 129, 5, HDR_ENTER, 0, 0, 0);
    script.abort_at(script.now() - 1 + LATENCY);
    script.idle(4);

    // An abort in the cycle of the 129th stub comes first, so that stub is a late beat
    script.event_beats(16'd76, 128, 6, HDR_ENTER, 0, 0, 0);
    script.abort_at(script.now());
    script.framed(2'(BEAT_STUB), 32'h7600_0001);
    script.idle(4);
    script.event_beats(16'd77, 2, 7);
  endfunction

  // ==========================================================================
  // RANDOM TRAFFIC
  // ==========================================================================
  function automatic raw_beat_t raw(input bit [1:0] user, input bit [31:0] data, input bit last);
    raw_beat_t beat;
    beat.user = user;
    beat.data = data;
    beat.last = last;
    return beat;
  endfunction

  function automatic void random_event(script_builder script, input bit [15:0] id,
                                       inout int next_slot);
    raw_beat_t beats[$];
    bit [31:0] words[$];
    bit [31:0] word;
    int stubs;
    int position;
    int crc_index;
    int choice;
    hdr_action_e action;
    int slot;

    choice = $urandom_range(99);
    stubs  = choice < 10 ? $urandom_range(126, 134) : choice < 25 ? 0 : $urandom_range(1, 12);
    word   = 32'(id);
    beats.push_back(raw(2'(BEAT_HEADER), word, 0));
    words.push_back(word);
    for (int stub = 0; stub < stubs; stub++) begin
      word = $urandom_range(7) == 0 && stub > 0 ? words[$] : $urandom();
      beats.push_back(raw(2'(BEAT_STUB), word, 0));
      words.push_back(word);
    end
    word = 32'(stubs);
    beats.push_back(raw(2'(BEAT_COUNT), word, 0));
    words.push_back(word);
    beats.push_back(raw(2'(BEAT_CRC), crc32_words(words), 1));

    // Faults, mostly one at a time
    repeat ($urandom_range(
        3
    ) == 0 ? $urandom_range(
        1, 2
    ) : 0) begin
      position  = $urandom_range(1, beats.size() - 1);
      crc_index = beats.size() - 1;
      case ($urandom_range(
          7
      ))
        0: beats[crc_index].data = beats[crc_index].data ^ 32'(1) << $urandom_range(31);
        1: beats[crc_index-1].data = beats[crc_index-1].data ^ 32'($urandom_range(1, 3));
        2: beats.insert(position, raw(2'($urandom_range(1, 3)), $urandom(), 1'($urandom_range(1))));
        3: beats.delete(position);
        4: beats[position].last = !beats[position].last;
        5: beats = beats[0:position-1];
        6: beats.insert(position, raw(2'(BEAT_HEADER), {16'($urandom), id}, 0));
        default: beats.insert(0, raw(2'($urandom_range(1, 3)), $urandom(), 1'($urandom_range(1))));
      endcase
    end

    foreach (beats[index]) begin
      if (beats[index].user == 2'(BEAT_HEADER)) begin
        choice = $urandom_range(99);
        if (index > 0 && choice < 60) begin
          action = HDR_DUPLICATE;
        end else begin
          action = choice < 85 ? HDR_ENTER : HDR_DROP;
        end
        slot = next_slot;
        if (action == HDR_ENTER) begin
          next_slot = (next_slot + 1) % SLOTS;
        end
        script.beat(beats[index].user, beats[index].data, beats[index].last, action, slot);
      end else begin
        script.beat(beats[index].user, beats[index].data, beats[index].last);
      end
      if ($urandom_range(19) == 0) begin
        script.idle($urandom_range(1, 3));
      end
    end
  endfunction

  function automatic void random_traffic(script_builder script, input int events);
    int next_slot = 0;
    int mark;
    for (int index = 0; index < events; index++) begin
      mark = script.now();
      random_event(script, 16'(100 + index), next_slot);
      if ($urandom_range(9) == 0) begin
        script.abort_at(mark + $urandom_range(script.now() - mark + LATENCY));
      end
      if ($urandom_range(3) == 0) begin
        script.idle($urandom_range(1, 6));
      end
    end
    script.idle(2);
  endfunction

  // ==========================================================================
  // TOKEN RATE
  // ==========================================================================
  // A header on every beat: entering headers first, then a mix with duplicates, drops and
  // aborts in the decision cycles, then a closing event
  function automatic void header_every_beat(script_builder script);
    int slot = 0;
    int choice;
    hdr_action_e action;
    int aborts[$];
    for (int index = 0; index < 64; index++) begin
      script.header(16'(200 + index), HDR_ENTER, slot);
      slot = (slot + 1) % SLOTS;
    end
    for (int index = 64; index < 256; index++) begin
      choice = $urandom_range(9);
      action = choice < 6 ? HDR_ENTER : choice < 9 ? HDR_DUPLICATE : HDR_DROP;
      script.header(16'(200 + index), action, slot);
      if (action == HDR_ENTER) slot = (slot + 1) % SLOTS;
      if ($urandom_range(7) == 0) aborts.push_back(script.now() - 1 + LATENCY);
    end
    script.event_beats(16'd500, 3, slot);
    script.idle(4);
    foreach (aborts[index]) script.abort_at(aborts[index]);
  endfunction

  // Frames of a header and a number of stubs with no count or CRC beat, each entering the
  // next slot, then one whole event
  function automatic void frames_no_trailer(script_builder script, input int frames,
                                            input int stubs);
    for (int frame = 0; frame < frames; frame++) begin
      script.event_beats(16'(600 + frame), stubs, frame % SLOTS, HDR_ENTER, 0, 0, 0);
    end
    script.event_beats(16'(600 + frames), 2, frames % SLOTS);
    script.idle(4);
  endfunction

  // Frames of a header and 0 to 8 stubs without trailers, in order and then shuffled, with
  // aborts behind the last stub of some frames
  function automatic void short_frames(script_builder script);
    int slot = 0;
    int stubs;
    int id = 700;
    int aborts[$];
    for (int round = 0; round < 3; round++) begin
      for (stubs = 0; stubs <= 8; stubs++) begin
        script.event_beats(16'(id), stubs, slot, HDR_ENTER, 0, 0, 0);
        id++;
        slot = (slot + 1) % SLOTS;
      end
    end
    for (int frame = 0; frame < 60; frame++) begin
      stubs = $urandom_range(8);
      script.event_beats(16'(id), stubs, slot, HDR_ENTER, 0, 0, 0);
      if (stubs > 0 && $urandom_range(5) == 0) aborts.push_back(script.now() - 1 + LATENCY);
      id++;
      slot = (slot + 1) % SLOTS;
    end
    script.event_beats(16'(id), 1, slot);
    script.idle(4);
    foreach (aborts[index]) script.abort_at(aborts[index]);
  endfunction

  // A late layer joins several open events in a row, each with a header and up to two stubs,
  // with aborts in the decision cycle of a header and behind a stub, then closes the last one
  function automatic void late_joins(script_builder script);
    int slot = 3;
    int stubs;
    int mark;
    int id = 800;
    int aborts[$];
    for (int round = 0; round < 8; round++) begin
      for (int join_index = 0; join_index < 6; join_index++) begin
        mark  = script.now();
        stubs = $urandom_range(2);
        script.header(16'(id), HDR_ENTER, slot);
        for (int stub = 0; stub < stubs; stub++) begin
          script.beat(2'(BEAT_STUB), $urandom());
        end
        if (join_index == round % 6 && join_index > 0) aborts.push_back(mark + LATENCY);
        if (join_index == (round + 3) % 6 && stubs > 0) begin
          aborts.push_back(mark + stubs + LATENCY);
        end
        id++;
        slot = (slot + 1) % SLOTS;
      end
      script.event_beats(16'(id), 2, slot);
      id++;
      slot = (slot + 1) % SLOTS;
      if (round % 2 == 1) script.idle($urandom_range(1, 3));
    end
    script.idle(4);
    foreach (aborts[index]) script.abort_at(aborts[index]);
  endfunction

endpackage
