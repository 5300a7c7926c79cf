-- Connection and retransmission machines against a lossy, reordering channel

const
  SEQ_N: 8;          -- sequence space
  DATA_LEN: 2;       -- bytes the host writes
  WINDOW: 2;         -- peer receive window in bytes
  SLOTS: 3;          -- messages in flight
  ISS: 6;            -- engine ISS, so the stream wraps
  IRS: 3;            -- peer ISS

type
  seq_t: 0..SEQ_N-1;
  count_t: 0..DATA_LEN;
  dup_t: 0..3;
  engine_t: enum {E_CLOSED, E_SYN_SENT, E_ESTABLISHED, E_FIN_WAIT_1,
                  E_FIN_WAIT_2, E_CLOSING, E_TIME_WAIT, E_DONE, E_RESET};
  peer_t: enum {P_LISTEN, P_SYN_RCVD, P_ESTABLISHED, P_LAST_ACK, P_DONE,
                P_RESET};
  msg_t: record
    valid: boolean;
    from_engine: boolean;
    syn: boolean;
    ack_flag: boolean;
    fin: boolean;
    rst: boolean;
    seq: seq_t;
    ack: seq_t;
    has_data: boolean;
    value: count_t;
  end;

var
  chan: array [0..SLOTS-1] of msg_t;
  e_state: engine_t;
  e_una: seq_t;
  e_nxt: seq_t;
  e_max: seq_t;
  e_rcv: seq_t;
  e_written: count_t;
  e_dup: dup_t;
  p_state: peer_t;
  p_rcv: seq_t;
  p_delivered: count_t;

-- Sequence arithmetic
function seq_add(a: seq_t; b: 0..SEQ_N): seq_t;
begin
  return (a + b) % SEQ_N;
end;

function seq_dist(from_seq: seq_t; to_seq: seq_t): 0..SEQ_N-1;
begin
  return (to_seq + SEQ_N - from_seq) % SEQ_N;
end;

function stream_off(s: seq_t): 0..SEQ_N-1;
begin
  return seq_dist(seq_add(ISS, 1), s);
end;

function fin_seq(): seq_t;
begin
  return seq_add(ISS, DATA_LEN + 1);
end;

-- Put a message on the channel, or lose it when the channel is full
procedure send(from_engine: boolean; syn: boolean; ack_flag: boolean;
               fin: boolean; rst: boolean; seq: seq_t; ack: seq_t;
               has_data: boolean; value: count_t);
var placed: boolean;
begin
  placed := false;
  for i: 0..SLOTS-1 do
    if !placed & !chan[i].valid then
      chan[i].valid := true;
      chan[i].from_engine := from_engine;
      chan[i].syn := syn;
      chan[i].ack_flag := ack_flag;
      chan[i].fin := fin;
      chan[i].rst := rst;
      chan[i].seq := seq;
      chan[i].ack := ack;
      chan[i].has_data := has_data;
      chan[i].value := value;
      placed := true;
    end;
  end;
end;

procedure clear_slot(i: 0..SLOTS-1);
begin
  undefine chan[i];
  chan[i].valid := false;
end;

procedure engine_ack();
begin
  send(true, false, true, false, false, e_nxt, e_rcv, false, 0);
end;

procedure peer_ack();
begin
  send(false, false, true, false, false, seq_add(IRS, 1), p_rcv, false, 0);
end;

-- Send one segment at sequence number s: a data byte or the FIN
procedure engine_segment(s: seq_t);
begin
  if stream_off(s) < DATA_LEN then
    send(true, false, true, false, false, s, e_rcv, true, stream_off(s));
  else
    send(true, false, true, true, false, s, e_rcv, false, 0);
  end;
end;

procedure engine_advance(s: seq_t);
begin
  e_nxt := seq_add(s, 1);
  if seq_dist(e_una, e_nxt) > seq_dist(e_una, e_max) then
    e_max := e_nxt;
  end;
end;

startstate
begin
  for i: 0..SLOTS-1 do
    clear_slot(i);
  end;
  e_state := E_CLOSED;
  e_una := ISS;
  e_nxt := ISS;
  e_max := ISS;
  undefine e_rcv;
  e_written := 0;
  e_dup := 0;
  p_state := P_LISTEN;
  undefine p_rcv;
  p_delivered := 0;
end;

-- Engine: active open and SYN retries
rule "engine open"
  e_state = E_CLOSED
==>
begin
  send(true, true, false, false, false, ISS, 0, false, 0);
  e_nxt := seq_add(ISS, 1);
  e_max := e_nxt;
  e_state := E_SYN_SENT;
end;

rule "engine SYN timeout"
  e_state = E_SYN_SENT
==>
begin
  send(true, true, false, false, false, ISS, 0, false, 0);
end;

-- Engine: host writes and transmission
rule "host writes"
  e_state = E_ESTABLISHED & e_written < DATA_LEN
==>
begin
  e_written := e_written + 1;
end;

rule "engine sends data"
  (e_state = E_ESTABLISHED | e_state = E_FIN_WAIT_1)
  & stream_off(e_nxt) < e_written
  & seq_dist(e_una, e_nxt) < WINDOW
==>
begin
  engine_segment(e_nxt);
  engine_advance(e_nxt);
end;

rule "engine sends FIN"
  e_state = E_ESTABLISHED & e_written = DATA_LEN & e_nxt = fin_seq()
==>
begin
  engine_segment(e_nxt);
  engine_advance(e_nxt);
  e_state := E_FIN_WAIT_1;
end;

rule "engine resends FIN after a rewind"
  e_state = E_FIN_WAIT_1 & e_nxt = fin_seq()
==>
begin
  engine_segment(e_nxt);
  engine_advance(e_nxt);
end;

rule "engine RTO rewinds to una"
  (e_state = E_ESTABLISHED | e_state = E_FIN_WAIT_1 | e_state = E_CLOSING)
  & e_una != e_max
==>
begin
  e_nxt := e_una;
  e_dup := 0;
  if e_state = E_CLOSING then
    engine_segment(e_nxt);
    engine_advance(e_nxt);
  end;
end;

rule "engine fast retransmit"
  e_dup = 3 & e_una != e_max
==>
begin
  engine_segment(e_una);
  e_dup := 0;
end;

rule "engine TIME-WAIT expires"
  e_state = E_TIME_WAIT
==>
begin
  e_state := E_DONE;
end;

-- Engine: segments from the peer
ruleset i: 0..SLOTS-1 do
  rule "engine receives"
    chan[i].valid & !chan[i].from_engine
  ==>
  var m: msg_t;
  begin
    m := chan[i];
    clear_slot(i);
    switch e_state
    case E_CLOSED:
      error "segment before the engine opened";
    case E_SYN_SENT:
      if m.rst then
        -- no RST is sent to a SYN in this model
        error "RST in SYN-SENT";
      elsif m.syn & m.ack_flag & m.ack = seq_add(ISS, 1) then
        e_una := m.ack;
        e_rcv := seq_add(m.seq, 1);
        e_state := E_ESTABLISHED;
        engine_ack();
      elsif m.ack_flag & m.ack != seq_add(ISS, 1) then
        send(true, false, false, false, true, m.ack, 0, false, 0);
      end;
    case E_DONE:
      -- closed: answer a retransmitted FIN with RST
      if !m.rst then
        send(true, false, false, false, true, m.ack, 0, false, 0);
      end;
    case E_RESET:
      -- nothing left to answer
    else
      if m.rst then
        if m.seq = e_rcv then
          e_state := E_RESET;
        end;
      elsif m.syn then
        engine_ack();
      else
        -- acknowledgment
        if seq_dist(e_una, m.ack) > 0 & seq_dist(e_una, m.ack) <= seq_dist(e_una, e_max) then
          e_una := m.ack;
          e_dup := 0;
          if seq_dist(e_una, e_nxt) > seq_dist(e_una, e_max) then
            e_nxt := e_una;
          end;
          if seq_dist(seq_add(ISS, 1), e_una) = DATA_LEN + 1 then
            if e_state = E_FIN_WAIT_1 then
              e_state := E_FIN_WAIT_2;
            elsif e_state = E_CLOSING then
              e_state := E_TIME_WAIT;
            end;
          end;
        elsif m.ack = e_una & !m.fin & e_una != e_max then
          if e_dup < 3 then
            e_dup := e_dup + 1;
          end;
        elsif seq_dist(e_una, m.ack) > seq_dist(e_una, e_max) then
          engine_ack();
        end;
        -- the peer's FIN
        if m.fin then
          if m.seq = e_rcv then
            e_rcv := seq_add(e_rcv, 1);
            if e_state = E_FIN_WAIT_2 then
              e_state := E_TIME_WAIT;
            elsif e_state = E_FIN_WAIT_1 then
              e_state := E_CLOSING;
            elsif e_state = E_ESTABLISHED then
              error "peer closed first";
            end;
          end;
          engine_ack();
        end;
      end;
    endswitch;
  end;
end;

-- Peer: passive open, in-order receive, close after the engine's FIN
rule "peer SYN-ACK timeout"
  p_state = P_SYN_RCVD
==>
begin
  send(false, true, true, false, false, IRS, p_rcv, false, 0);
end;

rule "peer FIN timeout"
  p_state = P_LAST_ACK
==>
begin
  send(false, false, true, true, false, seq_add(IRS, 1), p_rcv, false, 0);
end;

ruleset i: 0..SLOTS-1 do
  rule "peer receives"
    chan[i].valid & chan[i].from_engine
  ==>
  var m: msg_t;
  begin
    m := chan[i];
    clear_slot(i);
    if m.rst then
      if p_state != P_LISTEN & p_state != P_DONE & p_state != P_RESET
         & m.seq = p_rcv then
        p_state := P_RESET;
      end;
    else
      switch p_state
      case P_LISTEN:
        if m.syn then
          p_rcv := seq_add(m.seq, 1);
          p_state := P_SYN_RCVD;
          send(false, true, true, false, false, IRS, p_rcv, false, 0);
        else
          error "non-SYN segment in LISTEN";
        end;
      case P_DONE, P_RESET:
        -- closed peer: answer with RST
        send(false, false, false, false, true, m.ack, 0, false, 0);
      else
        if m.syn then
          if p_state = P_SYN_RCVD then
            send(false, true, true, false, false, IRS, p_rcv, false, 0);
          else
            peer_ack();
          end;
        else
          if p_state = P_SYN_RCVD & m.ack_flag & m.ack = seq_add(IRS, 1) then
            p_state := P_ESTABLISHED;
          end;
          if p_state = P_LAST_ACK & m.ack_flag & m.ack = seq_add(IRS, 2) then
            p_state := P_DONE;
          elsif p_state = P_ESTABLISHED | p_state = P_LAST_ACK then
            if m.has_data & m.seq = p_rcv then
              assert m.value = p_delivered "byte delivered out of order or altered";
              p_delivered := p_delivered + 1;
              p_rcv := seq_add(p_rcv, 1);
              peer_ack();
            elsif m.fin & m.seq = p_rcv & p_state = P_ESTABLISHED then
              assert p_delivered = DATA_LEN "FIN before the whole stream";
              p_rcv := seq_add(p_rcv, 1);
              p_state := P_LAST_ACK;
              send(false, false, true, true, false, seq_add(IRS, 1), p_rcv, false, 0);
            elsif m.fin & p_state = P_LAST_ACK then
              send(false, false, true, true, false, seq_add(IRS, 1), p_rcv, false, 0);
            elsif m.has_data | m.fin then
              peer_ack();
            end;
          end;
        end;
      endswitch;
    end;
  end;
end;

-- Channel faults: loss and duplication; reordering is free
ruleset i: 0..SLOTS-1 do
  rule "channel loses"
    chan[i].valid
  ==>
  begin
    clear_slot(i);
  end;

  rule "channel duplicates"
    chan[i].valid & exists j: 0..SLOTS-1 do !chan[j].valid endexists
  ==>
  var m: msg_t;
  begin
    m := chan[i];
    send(m.from_engine, m.syn, m.ack_flag, m.fin, m.rst, m.seq, m.ack, m.has_data, m.value);
  end;
end;

-- Both ends closed: the run ends here
rule "both ends closed"
  (e_state = E_DONE | e_state = E_RESET) & (p_state = P_DONE | p_state = P_RESET)
==>
begin
end;

-- Properties
invariant "una never passes snd_max"
  seq_dist(ISS, e_una) <= seq_dist(ISS, e_max);

invariant "delivered bytes were written"
  p_delivered <= e_written;

invariant "an acknowledged FIN means the whole stream arrived"
  (e_state = E_FIN_WAIT_2 | e_state = E_TIME_WAIT | e_state = E_DONE) -> p_delivered = DATA_LEN;

liveness "both ends can finish"
  (e_state = E_DONE | e_state = E_RESET) & (p_state = P_DONE | p_state = P_RESET);
