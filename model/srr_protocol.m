-- Validate, drain and rollback protocol of one journal ring

const
  NUM_ADDR     : 2;
  NUM_VALUE    : 2;
  RING_SIZE    : 3;
  MAX_OUT      : 2;
  MAX_EPOCH    : 2;

type
  addr_t   : 0 .. NUM_ADDR - 1;
  value_t  : 0 .. NUM_VALUE;
  pos_t    : 0 .. RING_SIZE - 1;
  count_t  : 0 .. RING_SIZE;
  out_t    : 0 .. MAX_OUT;
  epoch_t  : 0 .. MAX_EPOCH;

  entry_t : record
    device    : boolean;
    written   : boolean;
    validated : boolean;
    issued    : boolean;
    addr      : addr_t;
    value     : value_t;
  end;

  write_t : record
    device : boolean;
    pos   : pos_t;
    addr  : addr_t;
    value : value_t;
  end;

var
  ring        : array [pos_t] of entry_t;
  head        : pos_t;
  start       : pos_t;
  tail        : pos_t;
  count       : count_t;
  open_count  : count_t;
  issue_pos   : pos_t;
  issued      : count_t;

  -- write channel and response channel, both in order
  channel     : array [out_t] of write_t;
  channel_len : out_t;
  responses   : out_t;

  memory      : array [addr_t] of value_t;
  golden      : array [addr_t] of value_t;
  open_value  : array [addr_t] of value_t;
  next_expect : pos_t;
  -- program-order memory image when each device store was accepted
  snapshot    : array [pos_t] of array [addr_t] of value_t;
  epochs      : epoch_t;

  -- checkpoint of one register: two slots, the select bit and the dirty bit
  reg_arch    : value_t;
  reg_slot    : array [0 .. 1] of value_t;
  reg_sel     : 0 .. 1;
  reg_dirty   : boolean;
  reg_golden  : value_t;

procedure advance(var p : pos_t);
begin
  if p = RING_SIZE - 1 then p := 0; else p := p + 1; endif;
end;

function open_device() : boolean;
var p : pos_t; n : count_t;
begin
  p := start;
  n := 0;
  while n < open_count do
    if ring[p].written & ring[p].device then return true; endif;
    advance(p);
    n := n + 1;
  endwhile;
  return false;
end;

function open_entry(a : addr_t) : count_t;
var p : pos_t; n : count_t;
begin
  p := start;
  n := 0;
  while n < open_count do
    if ring[p].written & !ring[p].device & ring[p].addr = a then return p + 1; endif;
    advance(p);
    n := n + 1;
  endwhile;
  return 0;
end;

startstate
begin
  for p : pos_t do
    ring[p].written := false;
    ring[p].validated := false;
    ring[p].issued := false;
    ring[p].device := false;
    undefine ring[p].addr;
    undefine ring[p].value;
    undefine snapshot[p];
  endfor;
  for o : out_t do undefine channel[o]; endfor;
  head := 0; start := 0; tail := 0; count := 0; open_count := 0;
  issue_pos := 0; issued := 0; channel_len := 0; responses := 0;
  for a : addr_t do memory[a] := 0; golden[a] := 0; open_value[a] := 0; endfor;
  next_expect := 0;
  epochs := 0;
  reg_arch := 0; reg_slot[0] := 0; reg_slot[1] := 0; reg_sel := 0; reg_dirty := false;
  reg_golden := 0;
end;

-- A committed register write goes to the log slot
procedure commit_register(v : value_t);
begin
  reg_slot[1 - reg_sel] := v;
  reg_dirty := true;
  reg_arch := v;
end;

-- VP on the checkpoint: flip a dirty word (one written in the VP cycle is dirty by then),
-- then clear dirty, which wins over the set of the same cycle
procedure checkpoint_vp();
begin
  if reg_dirty then reg_sel := 1 - reg_sel; endif;
  reg_dirty := false;
  reg_golden := reg_arch;
end;

ruleset v : 1 .. NUM_VALUE do
  rule "register commit"
    reg_arch != v
  ==>
  begin
    commit_register(v);
  endrule;
endruleset;

-- A store of the open epoch: coalesce into the open entry or allocate at the tail
ruleset a : addr_t; v : 1 .. NUM_VALUE do
  rule "store"
    epochs < MAX_EPOCH & !open_device() & (open_entry(a) != 0 | count < RING_SIZE)
  ==>
  var e : count_t;
  begin
    e := open_entry(a);
    if e != 0 then
      ring[e - 1].value := v;
    else
      ring[tail].written := true;
      ring[tail].device := false;
      ring[tail].validated := false;
      ring[tail].issued := false;
      ring[tail].addr := a;
      ring[tail].value := v;
      advance(tail);
      count := count + 1;
      open_count := open_count + 1;
    endif;
    open_value[a] := v;
  endrule;
endruleset;

-- A device store (doorbell) never coalesces; a second one in the epoch is held
rule "device store"
  epochs < MAX_EPOCH & !open_device() & count < RING_SIZE
==>
begin
  ring[tail].written := true;
  ring[tail].device := true;
  ring[tail].validated := false;
  ring[tail].issued := false;
  ring[tail].addr := 0;
  ring[tail].value := 1;
  for a : addr_t do snapshot[tail][a] := open_value[a]; endfor;
  advance(tail);
  count := count + 1;
  open_count := open_count + 1;
end;

-- Validation point: every open entry becomes validated, the checkpoint flips
procedure take_vp();
begin
  for p : pos_t do
    if ring[p].written & !ring[p].validated then
      ring[p].validated := true;
      if !ring[p].device then golden[ring[p].addr] := ring[p].value; endif;
    endif;
  endfor;
  start := tail;
  open_count := 0;
  epochs := epochs + 1;
  for a : addr_t do open_value[a] := golden[a]; endfor;
  checkpoint_vp();
end;

rule "validate"
  (open_count > 0 | reg_dirty) & epochs < MAX_EPOCH
==>
begin
  take_vp();
end;

-- A VP whose cycle carries a register write: the write belongs to the closing epoch
ruleset v : 1 .. NUM_VALUE do
  rule "validate with a register commit in the same cycle"
    epochs < MAX_EPOCH & reg_arch != v
  ==>
  begin
    commit_register(v);
    take_vp();
    -- the restart PC lies past this commit, so its value is part of the checkpoint
    reg_golden := v;
  endrule;
endruleset;

-- Rollback: discard the open epoch, keep what is validated
rule "rollback"
  open_count > 0 | reg_dirty
==>
begin
  for p : pos_t do
    if ring[p].written & !ring[p].validated then
      ring[p].written := false;
      ring[p].device := false;
      undefine ring[p].addr;
      undefine ring[p].value;
      undefine snapshot[p];
    endif;
  endfor;
  count := count - open_count;
  tail := start;
  open_count := 0;
  for a : addr_t do open_value[a] := golden[a]; endfor;
  reg_arch := reg_slot[reg_sel];
  reg_dirty := false;
  assert reg_arch = reg_golden "restore gives a register other than its value at the VP";
end;

-- Drain issue of the oldest validated entry not yet issued
rule "issue"
  issued < count - open_count & channel_len + responses < MAX_OUT
==>
begin
  assert ring[issue_pos].written & ring[issue_pos].validated & !ring[issue_pos].issued
    "drain issues an entry that is not validated or was issued before";
  ring[issue_pos].issued := true;
  channel[channel_len].device := ring[issue_pos].device;
  channel[channel_len].pos := issue_pos;
  channel[channel_len].addr := ring[issue_pos].addr;
  channel[channel_len].value := ring[issue_pos].value;
  channel_len := channel_len + 1;
  advance(issue_pos);
  issued := issued + 1;
end;

-- Memory takes the oldest write and answers
rule "memory write"
  channel_len > 0
==>
begin
  assert channel[0].pos = next_expect "write reaches memory out of ring order";
  if channel[0].device then
    for a : addr_t do
      assert memory[a] = snapshot[channel[0].pos][a]
        "device write sees memory other than the program order before it";
    endfor;
  else
    memory[channel[0].addr] := channel[0].value;
  endif;
  advance(next_expect);
  for o : 0 .. MAX_OUT - 1 do
    if o < channel_len - 1 then channel[o] := channel[o + 1]; endif;
  endfor;
  undefine channel[channel_len - 1];
  channel_len := channel_len - 1;
  responses := responses + 1;
end;

-- B response frees the head entry
rule "response"
  responses > 0
==>
begin
  assert issued > 0 "response with no write outstanding";
  assert ring[head].issued & ring[head].validated "response frees an entry that was not issued";
  ring[head].written := false;
  ring[head].validated := false;
  ring[head].issued := false;
  ring[head].device := false;
  undefine snapshot[head];
  undefine ring[head].addr;
  undefine ring[head].value;
  advance(head);
  count := count - 1;
  issued := issued - 1;
  responses := responses - 1;
end;

-- Bounded run ends with an empty journal; restart the epoch budget
rule "quiesce"
  epochs = MAX_EPOCH & count = 0 & channel_len = 0 & responses = 0
==>
begin
  epochs := 0;
end;

invariant "memory holds validated data once the journal is empty"
  (count = 0 & channel_len = 0 & responses = 0) ->
    forall a : addr_t do memory[a] = golden[a] endforall;

invariant "at most one open entry per address"
  forall p : pos_t do forall q : pos_t do
    (p != q & ring[p].written & ring[q].written & !ring[p].validated & !ring[q].validated
      & !ring[p].device & !ring[q].device)
      -> ring[p].addr != ring[q].addr
  endforall endforall;

invariant "nothing open is issued"
  forall p : pos_t do (ring[p].written & !ring[p].validated) -> !ring[p].issued endforall;

invariant "occupancy matches the pointers"
  count <= RING_SIZE & open_count <= count & issued <= count - open_count;
