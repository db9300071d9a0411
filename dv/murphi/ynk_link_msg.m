-- Link go-back-N protocol, message level

const
  WINDOW      : 2;   -- retry buffer entries
  SEQ_MOD     : 4;   -- sequence numbers, twice the window as in the product
  CRED_MOD    : 8;   -- cumulative credit count modulus
  VC_DEPTH    : 2;   -- receive buffer slots of the one VC
  DATA_MOD    : 3;   -- payload tag, not a multiple of SEQ_MOD
  CHAN_CAP    : 2;   -- flits in flight on the wire
  FLIT_FAULTS : 2;   -- bad CRC or lost valid, in total
  SB_FAULTS   : 2;   -- corrupted sideband words

type
  seq_t    : 0..SEQ_MOD-1;
  off_t    : 0..WINDOW;
  cred_t   : 0..CRED_MOD-1;
  occ_t    : 0..VC_DEPTH;
  data_t   : 0..DATA_MOD-1;
  slot_t   : 0..WINDOW-1;
  chan_i_t : 0..CHAN_CAP-1;
  chan_n_t : 0..CHAN_CAP;

  flit_t : record
    seq    : seq_t;
    data   : data_t;
    crc_ok : boolean;
  end;

  sb_t : record
    ack_seq  : seq_t;
    nack_tgl : boolean;
    nack_seq : seq_t;
    credit   : cred_t;
    crc_ok   : boolean;
  end;

var
  -- transmitter
  tx_base      : seq_t;
  tx_count     : off_t;
  tx_send      : off_t;
  tx_credit    : occ_t;
  tx_seen_cred : cred_t;
  tx_seen_tgl  : boolean;
  tx_next_data : data_t;
  tx_buf       : array [slot_t] of data_t;

  -- wire, transmitter to receiver
  chan_n : chan_n_t;
  chan   : array [chan_i_t] of flit_t;

  -- sideband wire, receiver to transmitter
  sb_full : boolean;
  sb      : sb_t;

  -- receiver
  rx_expected : seq_t;
  rx_episode  : boolean;
  rx_tgl      : boolean;
  rx_nack_seq : seq_t;
  rx_occ      : occ_t;
  rx_credit   : cred_t;
  rx_errors   : 0..FLIT_FAULTS;
  rx_want     : data_t;

  -- fault budget
  flit_faults : 0..FLIT_FAULTS;
  sb_faults   : 0..SB_FAULTS;

function seq_add(a : seq_t; b : 0..SEQ_MOD) : seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_diff(a : seq_t; b : seq_t) : 0..SEQ_MOD-1;
begin
  return (a - b + SEQ_MOD) % SEQ_MOD;
end;

procedure chan_push(f : flit_t);
begin
  chan[chan_n] := f;
  chan_n := chan_n + 1;
end;

procedure chan_pop();
begin
  for i : chan_i_t do
    if i < CHAN_CAP - 1 then
      chan[i] := chan[i + 1];
    end;
  end;
  chan_n := chan_n - 1;
  undefine chan[chan_n];
end;

procedure start_episode();
begin
  rx_episode := true;
  rx_tgl := !rx_tgl;
  rx_nack_seq := rx_expected;
  rx_errors := rx_errors + 1;
end;

---------------------------------------------------------------- transmitter

-- Write a new flit at the tail; it consumes one credit
rule "tx accepts a new flit"
  tx_count < WINDOW & tx_credit > 0
==>
begin
  tx_buf[seq_add(tx_base, tx_count) % WINDOW] := tx_next_data;
  tx_next_data := (tx_next_data + 1) % DATA_MOD;
  tx_count := tx_count + 1;
  tx_credit := tx_credit - 1;
end;

-- Send the entry at the send pointer, good, corrupted or with its valid lost
ruleset fault : 0..2 do
  rule "tx sends"
    tx_send < tx_count & chan_n < CHAN_CAP & (fault = 0 | flit_faults < FLIT_FAULTS)
  ==>
  var f : flit_t;
  begin
    f.seq := seq_add(tx_base, tx_send);
    f.data := tx_buf[f.seq % WINDOW];
    f.crc_ok := fault = 0;
    if fault != 0 then
      flit_faults := flit_faults + 1;
    end;
    if fault != 2 then
      chan_push(f);
    end;
    tx_send := tx_send + 1;
  end;
end;

-- Ack timeout: the timer may expire at any time, to cover every setting
rule "tx ack timeout"
  tx_count > 0 & tx_send > 0
==>
begin
  tx_send := 0;
end;

-- Sample the sideband word
rule "tx samples sideband"
  sb_full
==>
var advance : 0..SEQ_MOD-1;
var nack_off : 0..SEQ_MOD-1;
begin
  if sb.crc_ok then
    -- Release acknowledged entries
    advance := seq_diff(seq_add(sb.ack_seq, 1), tx_base);
    assert advance <= tx_count "ack outside the window";
    tx_base := seq_add(tx_base, advance);
    tx_count := tx_count - advance;
    if tx_send > advance then
      tx_send := tx_send - advance;
    else
      tx_send := 0;
    end;
    for i : slot_t do
      if i >= tx_count then
        undefine tx_buf[seq_add(tx_base, i) % WINDOW];
      end;
    end;

    -- Apply the credit difference
    tx_credit := tx_credit + (sb.credit - tx_seen_cred + CRED_MOD) % CRED_MOD;
    tx_seen_cred := sb.credit;

    -- Rewind on a new nack unless its flit is already acknowledged.
    -- A nack may name the tail, the next flit not yet written, because a
    -- corrupted duplicate opens an episode just like a corrupted new flit.
    if sb.nack_tgl != tx_seen_tgl then
      tx_seen_tgl := sb.nack_tgl;
      nack_off := seq_diff(sb.nack_seq, tx_base);
      assert nack_off <= tx_count | nack_off >= WINDOW "nack beyond the tail";
      if nack_off <= tx_count then
        tx_send := nack_off;
      end;
    end;
  end;
  sb_full := false;
  undefine sb;
end;

---------------------------------------------------------------- receiver

rule "rx takes a flit"
  chan_n > 0
==>
var f : flit_t;
var ahead : 0..SEQ_MOD-1;
begin
  f := chan[0];
  chan_pop();
  ahead := seq_diff(f.seq, rx_expected);
  if !f.crc_ok then
    if !rx_episode then
      start_episode();
    end;
  elsif ahead = 0 then
    -- Accept the expected flit
    rx_episode := false;
    assert rx_occ < VC_DEPTH "flit accepted without buffer space";
    assert f.data = rx_want "payload lost, duplicated or reordered";
    rx_occ := rx_occ + 1;
    rx_want := (rx_want + 1) % DATA_MOD;
    rx_expected := seq_add(rx_expected, 1);
  elsif ahead < WINDOW then
    -- Sequence gap
    if !rx_episode then
      start_episode();
    end;
  end;
  -- A good flit behind the expected one is a duplicate and is dropped silently
end;

rule "rx frees a slot"
  rx_occ > 0
==>
begin
  rx_occ := rx_occ - 1;
  rx_credit := (rx_credit + 1) % CRED_MOD;
end;

-- Drive the sideband; a newer word replaces one not yet sampled
ruleset bad : boolean do
  rule "rx drives sideband"
    !bad | sb_faults < SB_FAULTS
  ==>
  begin
    sb_full := true;
    sb.ack_seq := seq_add(rx_expected, SEQ_MOD - 1);
    sb.nack_tgl := rx_tgl;
    sb.nack_seq := rx_nack_seq;
    sb.credit := rx_credit;
    sb.crc_ok := !bad;
    if bad then
      sb_faults := sb_faults + 1;
    end;
  end;
end;

---------------------------------------------------------------- start

startstate
begin
  tx_base := 0;
  tx_count := 0;
  tx_send := 0;
  tx_credit := VC_DEPTH;
  tx_seen_cred := 0;
  tx_seen_tgl := false;
  tx_next_data := 0;
  undefine tx_buf;
  chan_n := 0;
  undefine chan;
  sb_full := false;
  undefine sb;
  rx_expected := 0;
  rx_episode := false;
  rx_tgl := false;
  rx_nack_seq := 0;
  rx_occ := 0;
  rx_credit := 0;
  rx_errors := 0;
  rx_want := 0;
  flit_faults := 0;
  sb_faults := 0;
end;

---------------------------------------------------------------- properties

-- Every credit is held by exactly one party
invariant "credits conserved"
  tx_credit + seq_diff(seq_add(tx_base, tx_count), rx_expected) + rx_occ
    + (rx_credit - tx_seen_cred + CRED_MOD) % CRED_MOD = VC_DEPTH;

invariant "receiver expects an entry of the window"
  seq_diff(rx_expected, tx_base) <= tx_count;

invariant "one error count per fault"
  rx_errors <= flit_faults;

invariant "no episode without a fault"
  flit_faults = 0 -> !rx_episode;

-- Every flit written is eventually acknowledged
liveness "retry buffer drains"
  tx_count = 0;
