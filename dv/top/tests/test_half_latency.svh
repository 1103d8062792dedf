// Link tests share a capture of the four words of every slot at the port and the trigger
// format that the register file holds in cycle 29 of each slot.
localparam int LinkUndecodable = 0;
localparam int LinkFull = 1;
localparam int LinkHalf = 2;

bit lk_watch;
logic [127:0] lk_words[longint];
logic [127:0] lk_capture;
bz_trig_format_t lk_format[longint];
bz_trig_format_t lk_previous;
bit lk_previous_valid;
longint lk_changes[$];
longint lk_last_slot = -1;
int unsigned lk_frames;
int unsigned lk_misplaced;

// SHAPE voted from the three copies of the register file's configuration
function automatic bz_trig_format_t lk_register_format();
  bz_cfg_t copy0;
  bz_cfg_t copy1;
  bz_cfg_t copy2;
  bz_shape_t shape;
  copy0 = `BZ_TMR_CFG.g_copy[0].value_q;
  copy1 = `BZ_TMR_CFG.g_copy[1].value_q;
  copy2 = `BZ_TMR_CFG.g_copy[2].value_q;
  shape = (copy0.shape & copy1.shape) | (copy0.shape & copy2.shape) | (copy1.shape & copy2.shape);
  return shape_format(shape);
endfunction

// Word q of slot s is due in lock-relative cycle 4s + 35 + q, which is cycle 32 + q
// after the slot's word 3, and cycle 29 of slot s is lock-relative cycle 4s + 32.
always @(negedge clk) begin
  if (lk_watch && env.lock_cycle >= 0 && env.now() > env.reset_until) begin
    longint relative;
    longint offset;
    longint slot;
    int q;
    bz_trig_format_t format;
    relative = env.relative(env.now());
    format = lk_register_format();
    if (lk_previous_valid && format != lk_previous) lk_changes.push_back(relative);
    lk_previous = format;
    lk_previous_valid = 1'b1;
    if (relative >= 32 && (relative - 32) % 4 == 0) lk_format[(relative-32)/4] = format;
    offset = relative - 3 - longint'(TriggerLatency);
    if (offset >= 0) begin
      slot = offset / 4;
      q = int'(offset % 4);
      if (vif.trig_valid !== 1'b1 || vif.trig_first !== (q == 0)) begin
        lk_misplaced++;
        env.error($sformatf("slot %0d word %0d: trig_valid_o %b trig_first_o %b in cycle %0d after its word 3",
                            slot, q, vif.trig_valid, vif.trig_first, 32 + q));
      end
      lk_capture[127-32*q-:32] = vif.trig_data;
      if (q == 3) begin
        if (slot != lk_last_slot + 1)
          env.error($sformatf("frame of slot %0d follows that of slot %0d", slot, lk_last_slot));
        lk_last_slot = slot;
        lk_words[slot] = lk_capture;
        lk_frames++;
      end
    end else if (vif.trig_valid !== 1'b0) begin
      lk_misplaced++;
      env.error($sformatf("trig_valid_o high %0d cycles after lock, before slot 0 is due",
                          relative));
    end
  end
end

// after a hard reset the slots count from 0 again
function automatic void lk_restart();
  lk_words.delete();
  lk_format.delete();
  lk_changes.delete();
  lk_step_first.delete();
  lk_step_last.delete();
  lk_step_run.delete();
  lk_previous_valid = 1'b0;
  lk_last_slot = -1;
endfunction

// bits 15:0 of the four words, which is all that a 16-bit serializer passes
function automatic logic [63:0] lk_low_halves(input logic [127:0] words);
  return {words[111:96], words[79:64], words[47:32], words[15:0]};
endfunction

function automatic bit lk_upper_zero(input logic [127:0] words);
  return words[127:112] == 0 && words[95:80] == 0 && words[63:48] == 0 && words[31:16] == 0;
endfunction

// a known header and a good CRC-8; the half frame's CRC is that of its bits with 64 zeros
// in front
function automatic bit lk_good(input logic [127:0] frame, input bit half);
  logic [1:0] header;
  header = half ? frame[63:62] : frame[127:126];
  if (header != TrigHeaderData && header != TrigHeaderControl) return 1'b0;
  return crc8_frame(half ? {64'd0, frame[63:0]} : frame) == frame[7:0];
endfunction

function automatic int lk_decode(input logic [127:0] words);
  if (lk_good(words, 1'b0)) return LinkFull;
  if (lk_upper_zero(words) && lk_good({64'd0, lk_low_halves(words)}, 1'b1)) return LinkHalf;
  return LinkUndecodable;
endfunction

// the frame a slot carries in the given width, a half frame in bits 63:0
function automatic logic [127:0] lk_frame(input logic [127:0] words, input bit half);
  return half ? {64'd0, lk_low_halves(words)} : words;
endfunction

function automatic string lk_width_name(input int width);
  case (width)
    LinkFull: return "full";
    LinkHalf: return "half";
    default: return "no";
  endcase
endfunction

// count bits of PRBS-7 from 7'h7F after skipping the first skip bits, the first in bit
// count - 1
function automatic logic [95:0] lk_prbs(input int skip, input int count);
  logic [6:0] state;
  logic [95:0] bits;
  logic feedback;
  state = PrbsSeed;
  bits  = '0;
  for (int i = 0; i < skip; i++) begin
    feedback = state[6] ^ state[5];
    state = {state[5:0], feedback};
  end
  for (int i = count - 1; i >= 0; i--) begin
    feedback = state[6] ^ state[5];
    bits[i] = feedback;
    state = {state[5:0], feedback};
  end
  return bits;
endfunction

// A training frame of the given type against the specification: header, tag, type,
// payload and zeros. Index counts the PRBS frames of its training from 0.
function automatic bit lk_training_good(input longint slot, input logic [127:0] frame,
                                        input bit half, input ctrl_type_e kind, input int index);
  int width;
  logic [95:0] payload;
  logic [95:0] expected;
  logic [1:0] header;
  logic [7:0] tag;
  logic [1:0] type_bits;
  logic [9:0] tail;
  width = half ? TrigHalfLatentBits : TrigLatentBits;
  header = half ? frame[63:62] : frame[127:126];
  tag = half ? frame[61:54] : frame[125:118];
  type_bits = half ? frame[53:52] : frame[117:116];
  payload = half ? 96'(frame[51:20]) : frame[115:20];
  tail = frame[19:10];
  if (kind == CtrlAlign) expected = half ? 96'(32'hBCBC_BCBC) : AlignPayload;
  else expected = lk_prbs(index * width, width);
  if (header != TrigHeaderControl || tag != 8'(slot) || type_bits != 2'(kind) ||
      payload != expected || tail != 0 || frame[9] != 1'b0 || (half && frame[127:64] != 0)) begin
    env.error($sformatf("slot %0d: %s %s frame %0d is %h, expected payload %h", slot,
                        half ? "half" : "full", (kind == CtrlAlign) ? "alignment" : "PRBS",
                        index, half ? frame[63:0] : frame, expected));
    return 1'b0;
  end
  return 1'b1;
endfunction

// traffic of accepts and calibration pulses a few slots ahead, skipping reserved slots
bit lk_traffic_on;
bit lk_reserved[int];
int unsigned lk_accepts;
bz_rng lk_rng;

task automatic lk_traffic();
  lk_rng = new(seed + 3100);
  lk_traffic_on = 1'b1;
  fork
    begin
      int slot;
      slot = env.slot_number + 4;
      while (lk_traffic_on) begin
        int unsigned pick;
        pick = lk_rng.below(100);
        if (!lk_reserved.exists(slot)) begin
          if (pick < 15) begin
            env.command(slot, FcAccept, int'(lk_rng.below(4)));
            lk_accepts++;
          end else if (pick < 18) begin
            env.command(slot, FcCalPulse, int'(lk_rng.below(4)));
          end
        end
        slot++;
        env.wait_until(env.cycle_of(slot - 3, 0));
      end
    end
  join_none
endtask

// link reset six slots ahead, past every slot that the traffic may have taken
function automatic int lk_link_reset();
  int slot;
  slot = env.slot_number + 6;
  lk_reserved[slot] = 1'b1;
  env.command(slot, FcLinkReset, 1);
  return slot;
endfunction

// state windows by absolute cycle, each bound taken where the state is certain
longint lk_config_first[$];
longint lk_config_last[$];
longint lk_run_first[$];
longint lk_run_last[$];

// each state change of the test falls in some cycle of [first, last], absolute cycles
longint lk_step_first[$];
longint lk_step_last[$];
bit lk_step_run[$];

task automatic lk_leave();
  lk_run_last.push_back(env.now());
  lk_step_first.push_back(env.now());
  env.leave_run();
  lk_config_first.push_back(env.now());
  lk_step_last.push_back(env.now());
  lk_step_run.push_back(1'b0);
endtask

task automatic lk_enter();
  lk_config_last.push_back(env.now());
  lk_step_first.push_back(env.now());
  env.enter_run();
  lk_run_first.push_back(env.now());
  lk_step_last.push_back(env.now());
  lk_step_run.push_back(1'b1);
endtask

// a new format as a host sets it: configuration state, SHAPE, then a link reset
task automatic lk_change(input logic [15:0] shape, output int reset_slot);
  if (env.chain.cfg.run) lk_leave();
  env.write_shape(shape);
  reset_slot = lk_link_reset();
endtask

// A slot is in flight from its phase 0 to cycle 30, lock-relative 4s to 4s + 33.
function automatic bit lk_in_flight(input longint slot, input longint first, input longint last);
  longint start;
  start = env.cycle_of(int'(slot), 0);
  return start <= last && start + 33 >= first;
endfunction

// The model leaves the suspect bit open for the slots in flight during a state change,
// because the bench does not know its cycle. A single change still splits them in slot
// order, clean then suspect on leaving the run state and the reverse on entering it, and
// the slots in flight in the window's configuration-state end are suspect. Returns the
// data frames judged.
function automatic int lk_check_steps(input string name);
  int judged;
  judged = 0;
  foreach (lk_step_first[i]) begin
    longint first_slot;
    longint last_slot;
    longint config_cycle;
    int flips;
    int frames;
    bit previous;
    first_slot = (env.relative(lk_step_first[i]) - 33) / 4 - 1;
    last_slot = env.relative(lk_step_last[i]) / 4 + 1;
    config_cycle = lk_step_run[i] ? lk_step_first[i] : lk_step_last[i];
    flips = 0;
    frames = 0;
    previous = lk_step_run[i];
    for (longint slot = (first_slot < 0) ? 0 : first_slot; slot <= last_slot; slot++) begin
      logic [127:0] frame;
      int width;
      bit half;
      if (!lk_words.exists(slot) ||
          !lk_in_flight(slot, lk_step_first[i], lk_step_last[i])) continue;
      width = lk_decode(lk_words[slot]);
      if (width == LinkUndecodable) continue;
      half = width == LinkHalf;
      frame = lk_frame(lk_words[slot], half);
      if ((half ? frame[63:62] : frame[127:126]) != TrigHeaderData) continue;
      frames++;
      if (frame[9] !== previous) begin
        flips++;
        if (flips > 1)
          env.error($sformatf("%s: slot %0d suspect %b out of order while %s the run state",
                              name, slot, frame[9], lk_step_run[i] ? "entering" : "leaving"));
      end
      previous = frame[9];
      if (lk_in_flight(slot, config_cycle, config_cycle) && frame[9] !== 1'b1)
        env.error($sformatf("%s: slot %0d in flight in the configuration state is not suspect",
                            name, slot));
    end
    if (frames == 0)
      env.error($sformatf("%s: no data frame in flight while %s the run state", name,
                          lk_step_run[i] ? "entering" : "leaving"));
    judged += frames;
  end
  return judged;
endfunction

// SUSPECT_FRAMES counts the suspect data frames sent, so it is held to those seen at the
// port since seen_before was taken. The model takes every open slot as suspect, which
// bounds them from above. Returns what check_counters_with() adds to the model's count.
function automatic int lk_suspect_extra(input string name, input int unsigned seen_before);
  int seen;
  int judged;
  seen = int'(env.suspect_frames_seen - seen_before);
  judged = lk_check_steps(name);
  if (seen == 0 || seen > env.chain.counts[CntSuspectFrames])
    env.error($sformatf("%s: %0d suspect data frames at the port, at most %0d expected", name, seen,
                        env.chain.counts[CntSuspectFrames]));
  $display("%s: %0d suspect data frames at the port, at most %0d by the model, %0d judged across %0d state changes",
           name, seen, env.chain.counts[CntSuspectFrames], judged, lk_step_first.size());
  return seen - env.chain.counts[CntSuspectFrames];
endfunction

// The frames of slots first to last, all of them in the run state and in one SHAPE: on
// time, in the SHAPE's width, with the register's format in cycle 29, the slot's tag,
// data frames clean with 0 above the latents in use, and training frames as specified.
// Training frames are expected from reset_slot on, -1 for none.
function automatic void lk_check_run(input string name, input longint first, input longint last,
                                     input logic [15:0] shape, input longint reset_slot,
                                     output int data, output int training);
  bz_shape_t fields;
  bz_trig_format_t format;
  int expected_width;
  int used;
  int field_bits;
  int wrong;
  longint training_end;
  fields = bz_shape_t'(shape[ShapeWidth-1:0]);
  format = shape_format(fields);
  expected_width = fields.link_half ? LinkHalf : LinkFull;
  used = (int'(fields.latents) + 1) * format_width(format);
  field_bits = fields.link_half ? TrigHalfLatentBits : TrigLatentBits;
  training_end = (reset_slot < 0) ? -1 :
      reset_slot + longint'(env.chain.cfg.align_len) + longint'(env.chain.cfg.prbs_len);
  data = 0;
  training = 0;
  wrong = 0;
  for (longint slot = first; slot <= last; slot++) begin
    logic [127:0] frame;
    logic [95:0] field;
    int width;
    bit half;
    if (!lk_words.exists(slot)) begin
      env.error($sformatf("%s: no frame of slot %0d at the port", name, slot));
      wrong++;
      continue;
    end
    width = lk_decode(lk_words[slot]);
    half = fields.link_half;
    if (!lk_format.exists(slot) || lk_format[slot] != format)
      env.error($sformatf("%s: slot %0d, the register holds format %h in cycle 29, SHAPE %h written",
                          name, slot, lk_format.exists(slot) ? lk_format[slot] : 'x, shape));
    if (half && !lk_upper_zero(lk_words[slot]))
      env.error($sformatf("%s: slot %0d half-link words with bits 31:16 set: %h", name, slot,
                          lk_words[slot]));
    if (width != expected_width) begin
      if (wrong < 8)
        env.error($sformatf("%s: slot %0d decodes on the %s link, SHAPE %h selects the %s link: %h",
                            name, slot, lk_width_name(width), shape,
                            lk_width_name(expected_width), lk_words[slot]));
      wrong++;
      continue;
    end
    frame = lk_frame(lk_words[slot], half);
    if (slot >= reset_slot && slot < training_end && reset_slot >= 0) begin
      longint index;
      index = slot - reset_slot;
      if (index < longint'(env.chain.cfg.align_len))
        void'(lk_training_good(slot, frame, half, CtrlAlign, int'(index)));
      else
        void'(lk_training_good(slot, frame, half, CtrlPrbs,
                               int'(index - longint'(env.chain.cfg.align_len))));
      training++;
      continue;
    end
    if ((half ? frame[63:62] : frame[127:126]) != TrigHeaderData) begin
      env.error($sformatf("%s: slot %0d carries a control frame %h in the run state", name, slot,
                          frame));
      continue;
    end
    if ((half ? frame[61:54] : frame[125:118]) != 8'(slot))
      env.error($sformatf("%s: slot %0d frame %h carries the tag of another slot", name, slot,
                          frame));
    if (frame[9] !== 1'b0)
      env.error($sformatf("%s: slot %0d computed in the run state is suspect", name, slot));
    field = half ? 96'(frame[51:20]) : frame[115:20];
    if (used < field_bits && (field >> used) != 0)
      env.error($sformatf("%s: slot %0d latent field %h is not 0 above bit %0d", name, slot, field,
                          used - 1));
    data++;
  end
endfunction

localparam int HalfLatencySlots = 2000;

// a training at the reset values of ALIGN_LEN and PRBS_LEN
localparam int TrainingSlots = int'(AlignLenReset) + int'(PrbsLenReset);

task automatic test_half_latency();
  int indices[$];
  logic [15:0] shapes[3];
  longint first[3];
  longint last[3];
  int reset_slots[3];
  int data[3];
  int training[3];
  int total;
  planned_cycles = 500_000;
  env.ro_rx.ready_percent = 80;

  // 16 latents of 2 bits, 5 of 6 bits, and 8 of 4 bits at stride 1, all on the half link
  shapes[0] = 16'(make_format_shape(2, 8, 16, 8, 2, 1'b1));
  shapes[1] = 16'(make_format_shape(2, 8, 5, 8, 6, 1'b1));
  shapes[2] = 16'(make_format_shape(1, 2, 8, 4, 4, 1'b1));
  bring_up_shape(64, shapes[0], {2'(ModeReconstruction), 2'(ModeEither)});
  lk_watch = 1'b1;
  dec_probe_on = 1'b1;
  lk_run_first.push_back(env.now());
  lk_traffic();

  // the first link reset falls in the run, the later ones in the configuration state
  foreach (shapes[i]) begin
    if (i == 0) begin
      reset_slots[i] = lk_link_reset();
    end else begin
      lk_change(shapes[i], reset_slots[i]);
      lk_enter();
    end
    first[i] = env.slot_number + 1;
    last[i]  = first[i] + HalfLatencySlots + 30;
    env.wait_until(env.cycle_of(int'(last[i]) + 1, 0));
  end
  lk_traffic_on = 1'b0;
  env.wait_cycles(300);
  env.drain(20_000);

  // every slot of each run on time and on the half link, in the run state throughout
  total = 0;
  foreach (shapes[i]) begin
    int window_data;
    lk_check_run($sformatf("SHAPE %h", shapes[i]), first[i], last[i], shapes[i],
                 (i == 0) ? reset_slots[i] : -1, data[i], training[i]);
    if (i > 0) begin
      lk_check_run($sformatf("SHAPE %h training", shapes[i]), reset_slots[i],
                   reset_slots[i] + TrainingSlots - 1, shapes[i], reset_slots[i], window_data,
                   training[i]);
      total += TrainingSlots;
    end
    if (data[i] < HalfLatencySlots)
      env.error($sformatf("SHAPE %h: only %0d data frames in the run", shapes[i], data[i]));
    if (training[i] != TrainingSlots)
      env.error($sformatf("SHAPE %h: %0d training frames after the link reset", shapes[i],
                          training[i]));
    total += int'(last[i] - first[i]) + 1;
    $display("half_latency: SHAPE %h, run of slots %0d to %0d with %0d data frames, %0d training frames from slot %0d, all on the half link",
             shapes[i], first[i], last[i], data[i], training[i], reset_slots[i]);
  end

  // the model saw every frame, none of them on the full link
  if (env.full_frames_checked != 0)
    env.error($sformatf("%0d frames compared on the full link", env.full_frames_checked));
  if (env.half_frames_checked < total || env.half_frames_checked + 12 < lk_frames)
    env.error($sformatf("%0d half-link frames compared with the model, %0d at the port",
                        env.half_frames_checked, lk_frames));
  if (env.trig_rx.mixed_frames != 0 || env.trig_rx.undecodable_frames != 0 ||
      env.trig_rx.upper_nonzero_frames != 0)
    env.error($sformatf("receiver: %0d mixed, %0d undecodable, %0d with bits 31:16 set",
                        env.trig_rx.mixed_frames, env.trig_rx.undecodable_frames,
                        env.trig_rx.upper_nonzero_frames));
  if (lk_misplaced != 0 || lk_frames < 3 * HalfLatencySlots)
    env.error($sformatf("%0d frames at the port, %0d words misplaced", lk_frames, lk_misplaced));
  if (dec_probe_mismatches != 0)
    env.error($sformatf("%0d decoder slots differ from the model", dec_probe_mismatches));
  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntLinkResets, CntTrainingFrames,
             CntAccepts, CntDroppedAccepts, CntLostRecords, CntSuspectFrames, CntRefusedWrites,
             CntTmrCorrected};
  check_counters_with(indices, CntSuspectFrames, lk_suspect_extra("half_latency", 0));
  $display("half_latency: %0d frames at the port in cycles 32 to 35 of their slots, %0d compared with the model (%0d data), %0d accepts, %0d records",
           lk_frames, env.half_frames_checked, env.data_frames_checked, lk_accepts,
           env.records_checked);
  pass_or_fail(3 * HalfLatencySlots, int'(lk_accepts) / 2);
endtask
