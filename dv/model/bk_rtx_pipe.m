-- Retransmission pipeline of one session, cycle by cycle

const
  TOTAL: 6;          -- bytes the host writes
  PART: 4;           -- partition size in bytes
  ROW: 2;            -- bytes per row
  MSS: 2;            -- bytes per segment
  WINDOW: 3;         -- peer window

type
  off_t: 0..TOTAL;
  beat_t: 0..MSS;
  dup_t: 0..3;
  frame_t: record
    active: boolean;
    resend: boolean;
    start: off_t;
    len: beat_t;
    beat: beat_t;
  end;
  wire_t: record
    valid: boolean;
    start: off_t;
    len: beat_t;
  end;

var
  part: array [0..PART-1] of off_t;   -- each byte holds its stream offset
  wr: off_t;                          -- written end
  una: off_t;
  rd: off_t;                          -- provisional read pointer of the scheduler
  max_sent: off_t;                    -- snd_max, moved at commit
  dup: dup_t;
  rewind_pending: boolean;
  rto_hold: boolean;                  -- after a rewind, one go-back segment until una moves
  rto_sent: boolean;
  frame: frame_t;
  seg: wire_t;                        -- committed segment on its way to the peer
  ack_valid: boolean;
  ack_value: off_t;
  peer_rcv: off_t;

function min_off(a: off_t; b: off_t): off_t;
begin
  if a < b then return a; else return b; end;
end;

-- Free base: una, or the start of a frame still reading, rounded down to its row
function free_base(): off_t;
var base: off_t;
begin
  base := una;
  if frame.active then
    base := min_off(base, frame.start);
  end;
  return base - (base % ROW);
end;

procedure clear_frame();
begin
  undefine frame;
  frame.active := false;
end;

procedure clear_seg();
begin
  undefine seg;
  seg.valid := false;
end;

startstate
begin
  for i: 0..PART-1 do
    undefine part[i];
  end;
  wr := 0;
  una := 0;
  rd := 0;
  max_sent := 0;
  dup := 0;
  rewind_pending := false;
  rto_hold := false;
  rto_sent := false;
  clear_frame();
  clear_seg();
  ack_valid := false;
  undefine ack_value;
  peer_rcv := 0;
end;

ruleset take_ack: boolean; rto: boolean; host_write: boolean; lose: boolean;
        preempt: boolean do
  rule "clock"
    true
  ==>
  var usable: 0..WINDOW;
  var len: beat_t;
  begin
    -- bk_trx: an ACK is applied before anything else in the cycle
    if take_ack & ack_valid then
      if ack_value > una & ack_value <= max_sent then
        una := ack_value;
        dup := 0;
        rto_hold := false;
        rto_sent := false;
        if rd < una then
          rd := una;
        end;
      elsif ack_value = una & una != max_sent & dup < 3 then
        dup := dup + 1;
      end;
      ack_valid := false;
      undefine ack_value;
    end;

    -- bk_rtx: RTO expiry asks for a rewind
    if rto & una != max_sent then
      rewind_pending := true;
    end;

    -- bk_tx: a granted frame reads one byte a cycle; a preempted new-data frame is aborted
    if frame.active & preempt & !frame.resend then
      -- roll back, but never below an una that an ACK moved meanwhile
      if frame.start > una then
        rd := frame.start;
      else
        rd := una;
      end;
      clear_frame();
    elsif frame.active then
      assert part[(frame.start + frame.beat) % PART] = frame.start + frame.beat
        "a frame read a byte that was overwritten";
      frame.beat := frame.beat + 1;
      if frame.beat = frame.len then
        -- commit at the last beat
        if frame.start + frame.len > max_sent then
          max_sent := frame.start + frame.len;
        end;
        if !lose then
          seg.valid := true;
          seg.start := frame.start;
          seg.len := frame.len;
        end;
        clear_frame();
      end;
    end;

    -- bk_sch: rewind and resend wait for the session's frame to finish
    if !frame.active then
      if rewind_pending then
        rd := una;
        rewind_pending := false;
        dup := 0;
        rto_hold := true;
        rto_sent := false;
      end;
      if dup = 3 & una != max_sent then
        len := min_off(MSS, max_sent - una);
        frame.active := true;
        frame.resend := true;
        frame.start := una;
        frame.len := len;
        frame.beat := 0;
        dup := 0;
      else
        if WINDOW > rd - una then
          usable := WINDOW - (rd - una);
        else
          usable := 0;
        end;
        len := min_off(min_off(MSS, usable), wr - rd);
        if rto_hold & rto_sent & rd < max_sent then
          len := 0;
        end;
        if len > 0 then
          if rto_hold & rd < max_sent then
            rto_sent := true;
          end;
          frame.active := true;
          frame.resend := false;
          frame.start := rd;
          frame.len := len;
          frame.beat := 0;
          rd := rd + len;
        end;
      end;
    end;

    -- Peer: in-order acceptance with the old prefix trimmed, cumulative ACK
    if seg.valid & !ack_valid then
      if seg.start <= peer_rcv & seg.start + seg.len > peer_rcv then
        peer_rcv := seg.start + seg.len;
      end;
      ack_valid := true;
      ack_value := peer_rcv;
      clear_seg();
    end;

    -- bk_ing: write up to a row a cycle, faster than bk_tx reads, if the partition has room
    for step: 1..ROW do
      if host_write & wr < TOTAL & wr - free_base() < PART then
        part[wr % PART] := wr;
        wr := wr + 1;
      end;
    end;
  end;
end;

invariant "una never passes snd_max"
  una <= max_sent;

invariant "snd_max never passes the written end"
  max_sent <= wr;

invariant "the read pointer is never below una"
  rd >= una;

invariant "the peer never holds bytes that were not sent"
  peer_rcv <= max_sent;

liveness "every byte can be acknowledged"
  una = TOTAL;
