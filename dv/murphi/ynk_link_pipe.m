-- Link transmitter and receiver pipelines, cycle by cycle

const
  WINDOW      : 8;   -- retry buffer entries, as in the product
  SEQ_MOD     : 16;  -- 4-bit sequence numbers
  CRED_MOD    : 8;   -- cumulative credit count modulus
  VC_DEPTH    : 2;   -- receive buffer slots of the one VC
  DATA_MOD    : 3;   -- payload tag
  ACK_TIMEOUT : 8;   -- cycles without an ack advance, above the 5-cycle loop
  FLIT_FAULTS : 2;   -- bad CRC or lost valid, in total
  SB_FAULTS   : 1;   -- corrupted sideband words
  LT_BYPASS   : true;  -- sequence compare in LT also against expected + 1

type
  seq_t  : 0..SEQ_MOD-1;
  off_t  : 0..WINDOW;
  cred_t : 0..CRED_MOD-1;
  occ_t  : 0..VC_DEPTH;
  data_t : 0..DATA_MOD-1;
  slot_t : 0..WINDOW-1;

  flit_t : record
    valid  : boolean;
    seq    : seq_t;
    data   : data_t;
    crc_ok : boolean;
    wrap   : boolean;   -- last entry of a replay from a wrapped buffer
  end;

  -- receive register, with the LT compare results
  lt_t : record
    valid   : boolean;
    seq     : seq_t;
    data    : data_t;
    crc_ok  : boolean;
    ahead0  : 0..SEQ_MOD-1;  -- sequence minus expected
    ahead1  : 0..SEQ_MOD-1;  -- sequence minus expected + 1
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
  st          : flit_t;      -- granted flit in ST, written at the tail
  tx_buf      : array [slot_t] of data_t;
  tx_base     : seq_t;
  tx_count    : off_t;
  tx_send     : off_t;
  tx_free     : off_t;       -- registered free entries, read by the allocator
  tx_timer    : 0..ACK_TIMEOUT;
  tx_credit   : occ_t;
  tx_seen_cred: cred_t;
  tx_seen_tgl : boolean;
  tx_next     : data_t;
  tx_out      : flit_t;      -- output register, on the wire next cycle
  sb_in       : sb_t;        -- sideband input register

  -- receiver
  lt          : lt_t;
  rx_accepted : boolean;     -- the SA flit of the last cycle was accepted
  rx_expected : seq_t;
  rx_episode  : boolean;
  rx_tgl      : boolean;
  rx_nack_seq : seq_t;
  rx_occ      : occ_t;
  rx_credit   : cred_t;
  rx_errors   : 0..FLIT_FAULTS;
  rx_want     : data_t;
  sb_reg      : sb_t;        -- sideband output register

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

ruleset grant : boolean; fault : 0..2; sb_bad : boolean; drain : boolean do
rule "cycle"
  (!grant | (tx_free > (st.valid ? 1 : 0) & tx_credit > 0)) &
  (fault = 0 | (tx_out.valid & flit_faults < FLIT_FAULTS)) &
  (!sb_bad | sb_faults < SB_FAULTS) &
  (!drain | rx_occ > 0)
==>
var advance   : 0..SEQ_MOD-1;
var nack_off  : 0..SEQ_MOD-1;
var rewind    : boolean;
var rewind_to : off_t;
var sent      : boolean;
var out       : flit_t;
var count     : 0..WINDOW + 1;
var send      : 0..WINDOW + 1;
var credit    : 0..VC_DEPTH + CRED_MOD;
var ahead     : 0..SEQ_MOD-1;
var accept    : boolean;
var wire      : flit_t;
var sb_wire   : sb_t;
var expected  : seq_t;
begin
  ---------------------------------------------------------- transmitter

  -- Decode the registered sideband word
  advance := 0;
  rewind := false;
  rewind_to := 0;
  credit := tx_credit;
  if !isundefined(sb_in.crc_ok) & sb_in.crc_ok then
    advance := seq_diff(seq_add(sb_in.ack_seq, 1), tx_base);
    assert advance <= tx_count "ack outside the window";
    credit := credit + (sb_in.credit - tx_seen_cred + CRED_MOD) % CRED_MOD;
    tx_seen_cred := sb_in.credit;
    if sb_in.nack_tgl != tx_seen_tgl then
      tx_seen_tgl := sb_in.nack_tgl;
      nack_off := seq_diff(sb_in.nack_seq, seq_add(tx_base, advance));
      assert nack_off <= tx_count - advance | nack_off >= WINDOW "nack beyond the tail";
      if nack_off <= tx_count - advance then
        rewind := true;
        rewind_to := nack_off;
      end;
    end;
  end;

  -- Send from the old pointers, bypassing the ST flit at the tail
  undefine out;
  out.valid := false;
  sent := false;
  if tx_send < tx_count then
    out.valid := true;
    out.seq := seq_add(tx_base, tx_send);
    out.data := tx_buf[out.seq % WINDOW];
    out.crc_ok := true;
    out.wrap := tx_send = tx_count - 1 & !st.valid & tx_base % WINDOW + tx_count > WINDOW;
    sent := true;
  elsif st.valid then
    out.valid := true;
    out.seq := seq_add(tx_base, tx_count);
    out.data := st.data;
    out.crc_ok := true;
    out.wrap := false;
    sent := true;
  end;

  -- Write the ST flit at the tail
  count := tx_count;
  if st.valid then
    assert tx_count < WINDOW "retry buffer overflow";
    tx_buf[seq_add(tx_base, tx_count) % WINDOW] := st.data;
    count := count + 1;
  end;

  -- Release acknowledged entries and move the send pointer
  send := tx_send + (sent ? 1 : 0);
  for i : slot_t do
    if i < advance then
      undefine tx_buf[seq_add(tx_base, i) % WINDOW];
    end;
  end;
  tx_base := seq_add(tx_base, advance);
  count := count - advance;
  send := (send > advance) ? send - advance : 0;
  if rewind then
    send := rewind_to;
  end;

  -- Ack timeout resends from the oldest entry
  if advance > 0 | count = 0 then
    tx_timer := 0;
  elsif tx_timer = ACK_TIMEOUT - 1 then
    send := 0;
    tx_timer := 0;
  else
    tx_timer := tx_timer + 1;
  end;

  -- Grant a new flit into ST against the registered free count
  undefine st;
  st.valid := grant;
  if grant then
    st.data := tx_next;
    tx_next := (tx_next + 1) % DATA_MOD;
    credit := credit - 1;
  end;

  assert credit <= VC_DEPTH "credits above buffer space";
  tx_credit := credit;
  tx_count := count;
  tx_send := send;
  tx_free := WINDOW - count;

  ---------------------------------------------------------- receiver

  -- SA: CRC and sequence decision on the receive register
  expected := rx_expected;
  accept := false;
  if lt.valid then
    ahead := (rx_accepted & LT_BYPASS) ? lt.ahead1 : lt.ahead0;
    if !lt.crc_ok then
      if !rx_episode then
        rx_episode := true;
        rx_tgl := !rx_tgl;
        rx_nack_seq := rx_expected;
        rx_errors := rx_errors + 1;
      end;
    elsif ahead = 0 then
      accept := true;
      rx_episode := false;
      assert rx_occ < VC_DEPTH "flit accepted without buffer space";
      assert lt.data = rx_want "payload lost, duplicated or reordered";
      rx_want := (rx_want + 1) % DATA_MOD;
      rx_expected := seq_add(rx_expected, 1);
    elsif ahead < WINDOW then
      if !rx_episode then
        rx_episode := true;
        rx_tgl := !rx_tgl;
        rx_nack_seq := rx_expected;
        rx_errors := rx_errors + 1;
      end;
    end;
  end;

  -- Free a VC slot at the downstream grant
  if drain then
    rx_occ := rx_occ - 1;
    rx_credit := (rx_credit + 1) % CRED_MOD;
  end;
  if accept then
    rx_occ := rx_occ + 1;
  end;

  -- LT: the wire flit is registered with its sequence compares
  wire := tx_out;
  if fault = 1 then
    cover wire.wrap "CRC error on the last flit of a replay while the buffer wraps";
    wire.crc_ok := false;
    flit_faults := flit_faults + 1;
  elsif fault = 2 then
    undefine wire;
    wire.valid := false;
    flit_faults := flit_faults + 1;
  end;
  undefine lt;
  lt.valid := wire.valid;
  if wire.valid then
    lt.seq := wire.seq;
    lt.data := wire.data;
    lt.crc_ok := wire.crc_ok;
    lt.ahead0 := seq_diff(wire.seq, expected);
    lt.ahead1 := seq_diff(wire.seq, seq_add(expected, 1));
  end;
  rx_accepted := accept;

  -- Sideband: the wire word is sampled by the transmitter, the register reloads
  sb_wire := sb_reg;
  if sb_bad then
    sb_wire.crc_ok := false;
    sb_faults := sb_faults + 1;
  end;
  sb_in := sb_wire;
  sb_reg.ack_seq := seq_add(rx_expected, SEQ_MOD - 1);
  sb_reg.nack_tgl := rx_tgl;
  sb_reg.nack_seq := rx_nack_seq;
  sb_reg.credit := rx_credit;
  sb_reg.crc_ok := true;

  tx_out := out;
end;
end;

startstate
begin
  undefine st;
  st.valid := false;
  undefine tx_buf;
  tx_base := 0;
  tx_count := 0;
  tx_send := 0;
  tx_free := WINDOW;
  tx_timer := 0;
  tx_credit := VC_DEPTH;
  tx_seen_cred := 0;
  tx_seen_tgl := false;
  tx_next := 0;
  undefine tx_out;
  tx_out.valid := false;
  undefine sb_in;
  undefine lt;
  lt.valid := false;
  rx_accepted := false;
  rx_expected := 0;
  rx_episode := false;
  rx_tgl := false;
  rx_nack_seq := 0;
  rx_occ := 0;
  rx_credit := 0;
  rx_errors := 0;
  rx_want := 0;
  sb_reg.ack_seq := SEQ_MOD - 1;
  sb_reg.nack_tgl := false;
  sb_reg.nack_seq := 0;
  sb_reg.credit := 0;
  sb_reg.crc_ok := true;
  flit_faults := 0;
  sb_faults := 0;
end;

invariant "one error count per fault"
  rx_errors <= flit_faults;

invariant "no episode without a fault"
  flit_faults = 0 -> !rx_episode;

liveness "retry buffer drains"
  tx_count = 0 & !st.valid;
