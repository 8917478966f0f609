-- Insert and lookup pipeline of the journal, cycle by cycle

const
  RING      : 2;    -- journal slots of the context
  NUM_ADDR  : 1;    -- word addresses
  LANES     : 2;    -- byte lanes of a word
  INFLIGHT  : 2;    -- in-flight store table

type
  slot_t   : 0 .. RING - 1;
  cnt_t    : 0 .. RING;
  addr_t   : 0 .. NUM_ADDR - 1;
  lane_t   : 0 .. LANES - 1;
  byte_t   : 0 .. 1;
  word_t   : array [lane_t] of byte_t;
  mask_t   : array [lane_t] of boolean;
  ifl_t    : 0 .. INFLIGHT - 1;
  kind_t   : enum { IDLE, STORE, LOAD };
  -- request encoding for the ruleset: 0 none, 1 a store of the whole word, 2 a store of lane 0
  -- alone, 3 a load; a store to lane 1 alone behaves as lane 0 does, so it is left out. A store
  -- writes the complement of the newest value of each of its bytes, so a stale byte always shows.
  req_t    : 0 .. 3;

  tag_t : record
    written         : boolean;
    validated       : boolean;
    newer_open      : boolean;
    newer_validated : boolean;
    addr            : addr_t;
    mask            : mask_t;
  end;

  inflight_t : record
    valid : boolean;
    slot  : slot_t;
    addr  : addr_t;
    data  : word_t;
    mask  : mask_t;
    final : boolean;
  end;

  stage_t : record
    kind    : kind_t;
    addr    : addr_t;
    data    : word_t;
    mask    : mask_t;
    slot    : slot_t;          -- store: target slot once selected
    ifl     : ifl_t;           -- store: its in-flight entry
    match   : array [slot_t] of boolean;
    cap_hit : mask_t;          -- load: lanes captured from the in-flight table
    cap     : word_t;
    expect  : word_t;          -- load: program-order value at acceptance
    need    : mask_t;          -- load: lanes it needs
    src     : array [lane_t] of 0 .. RING;   -- load: source slot of each lane, RING = memory
  end;

var
  tags     : array [slot_t] of tag_t;
  sram     : array [slot_t] of word_t;
  head     : slot_t;
  start    : slot_t;
  tail     : slot_t;
  count    : cnt_t;
  opened   : cnt_t;
  inflight : array [ifl_t] of inflight_t;
  newest   : ifl_t;     -- the younger of the two in-flight entries (age order, INFLIGHT = 2)
  memory   : array [addr_t] of word_t;

  match_st : stage_t;   -- stage 1: compare
  sel_st   : stage_t;   -- stage 2: select, allocate or coalesce; loads pick sources
  read_st  : stage_t;   -- SRAM read for a merge or a load
  wr_st    : stage_t;   -- merge and SRAM write; load answer

  shadow    : array [addr_t] of word_t;   -- program order, open epoch included
  validated : array [addr_t] of word_t;   -- program order at the last VP

procedure advance(var p : slot_t);
begin
  if p = RING - 1 then p := 0; else p := p + 1; endif;
end;

procedure clear_stage(var s : stage_t);
begin
  s.kind := IDLE;
  undefine s.addr; undefine s.data; undefine s.mask; undefine s.slot; undefine s.ifl;
  undefine s.match; undefine s.cap_hit; undefine s.cap; undefine s.expect; undefine s.need;
  undefine s.src;
end;

function is_open(s : slot_t) : boolean;
begin
  return tags[s].written & !tags[s].validated;
end;

function store_in_pipe() : boolean;
begin
  return match_st.kind = STORE | sel_st.kind = STORE | read_st.kind = STORE | wr_st.kind = STORE;
end;

function inflight_busy() : boolean;
begin
  for i : ifl_t do if inflight[i].valid then return true; endif; endfor;
  return false;
end;

-- Held slots: matched by a load not yet past its SRAM read
function held(s : slot_t) : boolean;
begin
  return (sel_st.kind = LOAD & sel_st.match[s]) | (read_st.kind = LOAD & read_st.match[s]);
end;

startstate
begin
  for s : slot_t do
    tags[s].written := false; tags[s].validated := false; tags[s].newer_validated := false;
    tags[s].newer_open := false;
    undefine tags[s].addr; undefine tags[s].mask; undefine sram[s];
  endfor;
  for i : ifl_t do
    inflight[i].valid := false; undefine inflight[i].slot; undefine inflight[i].addr;
    undefine inflight[i].data; undefine inflight[i].mask; undefine inflight[i].final;
  endfor;
  head := 0; start := 0; tail := 0; count := 0; opened := 0; newest := 0;
  for a : addr_t do for l : lane_t do
    memory[a][l] := 0; shadow[a][l] := 0; validated[a][l] := 0;
  endfor; endfor;
  clear_stage(match_st); clear_stage(sel_st); clear_stage(read_st); clear_stage(wr_st);
end;

-- One clock cycle. req: new request; event: 1 a VP is asked for, 2 an error is flagged
-- (an error in the same cycle as a VP request wins, so that case is event 2);
-- drain: 1 the oldest validated entry is written to memory and its B frees it.
ruleset req : req_t; event : 0 .. 2; drain : 0 .. 1 do
rule "cycle"
  true
==>
var
  n_match, n_sel, n_read, n_wr : stage_t;
  stall_sel, hold_match, fault : boolean;
  vp                           : boolean;
  h, i, free_ifl               : 0 .. RING + INFLIGHT;
  j                            : ifl_t;
  found                        : boolean;
  merged                       : word_t;
  mm                           : mask_t;
  answer                       : word_t;
  a                            : addr_t;
  full                         : boolean;
begin
  clear_stage(n_match); clear_stage(n_sel); clear_stage(n_read); clear_stage(n_wr);
  stall_sel := false;

  -- VP when triggered, with no store of the context in the pipeline or in-flight table,
  -- and no error in this cycle; the error wins
  fault := event = 2;
  vp := event = 1 & !store_in_pipe() & !inflight_busy() & opened > 0;

  ---------------------------------------------------------------- stage 4: merge, write, answer
  if wr_st.kind = STORE then
    merged := wr_st.data;
    for l : lane_t do
      if !wr_st.mask[l] & tags[wr_st.slot].mask[l] then merged[l] := sram[wr_st.slot][l]; endif;
    endfor;
    sram[wr_st.slot] := merged;
    for l : lane_t do
      tags[wr_st.slot].mask[l] := tags[wr_st.slot].mask[l] | wr_st.mask[l];
    endfor;
    inflight[wr_st.ifl].valid := false;
    undefine inflight[wr_st.ifl].slot; undefine inflight[wr_st.ifl].addr;
    undefine inflight[wr_st.ifl].data; undefine inflight[wr_st.ifl].mask;
    undefine inflight[wr_st.ifl].final;
  elsif wr_st.kind = LOAD then
    for l : lane_t do
      if wr_st.need[l] then
        assert wr_st.data[l] = wr_st.expect[l] "load returns a byte that is not the newest";
      endif;
    endfor;
  endif;

  ---------------------------------------------------------------- stage 3: SRAM read
  if read_st.kind = LOAD then
    -- read the sources chosen at selection; a VP since then changes no choice
    n_wr := read_st;
    for l : lane_t do
      if read_st.need[l] & read_st.cap_hit[l] then
        n_wr.data[l] := read_st.cap[l];
      elsif read_st.need[l] then
        if read_st.src[l] = RING then
          n_wr.data[l] := memory[read_st.addr][l];
        else
          n_wr.data[l] := sram[read_st.src[l]][l];
        endif;
      endif;
    endfor;
    undefine n_wr.src;
  elsif read_st.kind = STORE then
    -- merge reads the old word; the write stage merges it
    n_wr := read_st;
  endif;

  ---------------------------------------------------------------- stage 2: select
  if sel_st.kind = STORE then
    -- newest in-flight store of the same word, other than this one
    h := RING + INFLIGHT;
    for j : ifl_t do
      if inflight[j].valid & j != sel_st.ifl & inflight[j].addr = sel_st.addr then h := j; endif;
    endfor;
    if h != RING + INFLIGHT & !inflight[h].final then
      -- the older store's merge is still pending: wait
      stall_sel := true;
    else
      -- open hit among the matched slots or the older in-flight store's slot
      found := false;
      for s : slot_t do
        if sel_st.match[s] & is_open(s) & tags[s].addr = sel_st.addr then
          found := true; n_read := sel_st; n_read.slot := s;
        endif;
      endfor;
      if !found & h != RING + INFLIGHT then
        found := true; n_read := sel_st; n_read.slot := inflight[h].slot;
      endif;
      if found then
        undefine n_read.match;
        inflight[sel_st.ifl].slot := n_read.slot;
        -- take the older in-flight word when it is final
        if h != RING + INFLIGHT then
          merged := inflight[h].data;
          for l : lane_t do
            if sel_st.mask[l] then merged[l] := sel_st.data[l]; endif;
            mm[l] := sel_st.mask[l] | inflight[h].mask[l];
          endfor;
          n_read.data := merged; n_read.mask := mm;
          inflight[sel_st.ifl].data := merged; inflight[sel_st.ifl].mask := mm;
        endif;
        inflight[sel_st.ifl].final := true;
      else
        -- allocate at the tail unless the journal is full or the slot is held
        if count = RING | held(tail) then
          stall_sel := true;
        else
          for s : slot_t do
            if sel_st.match[s] & tags[s].written & tags[s].validated
               & tags[s].addr = sel_st.addr then
              tags[s].newer_open := true;
            endif;
          endfor;
          tags[tail].written := true; tags[tail].validated := false;
          tags[tail].newer_validated := false; tags[tail].newer_open := false;
          tags[tail].addr := sel_st.addr;
          for l : lane_t do tags[tail].mask[l] := false; endfor;
          n_read := sel_st; n_read.slot := tail; undefine n_read.match;
          inflight[sel_st.ifl].slot := tail; inflight[sel_st.ifl].final := true;
          advance(tail); count := count + 1; opened := opened + 1;
        endif;
      endif;
    endif;
  elsif sel_st.kind = LOAD then
    -- wait while a lane would come from memory but an older validated entry has it
    for l : lane_t do
      if sel_st.need[l] & !sel_st.cap_hit[l] then
        found := false;
        for s : slot_t do
          if sel_st.match[s] & tags[s].written & tags[s].mask[l]
             & (!tags[s].validated | !tags[s].newer_validated) then found := true; endif;
        endfor;
        for s : slot_t do
          if !found & sel_st.match[s] & tags[s].written & tags[s].validated
             & tags[s].newer_validated & tags[s].mask[l] then stall_sel := true; endif;
        endfor;
      endif;
    endfor;
    if !stall_sel then
      n_read := sel_st;
      for l : lane_t do
        n_read.src[l] := RING;
        if sel_st.need[l] & !sel_st.cap_hit[l] then
          found := false;
          -- the open entry first, then the newest validated entry
          for s : slot_t do
            if !found & sel_st.match[s] & tags[s].written & !tags[s].validated
               & tags[s].mask[l] then
              n_read.src[l] := s; found := true;
            endif;
          endfor;
          for s : slot_t do
            if !found & sel_st.match[s] & tags[s].written & tags[s].validated
               & !tags[s].newer_validated & tags[s].mask[l] then
              n_read.src[l] := s; found := true;
            endif;
          endfor;
        else
          undefine n_read.src[l];
        endif;
      endfor;
    endif;
  endif;
  if stall_sel then n_sel := sel_st; endif;

  ---------------------------------------------------------------- stage 1: match
  -- a store moves on only with a free in-flight entry; the stage holds otherwise
  free_ifl := RING + INFLIGHT;
  for j : ifl_t do if !inflight[j].valid then free_ifl := j; endif; endfor;
  hold_match := match_st.kind != IDLE
                & (stall_sel | (match_st.kind = STORE & free_ifl = RING + INFLIGHT));
  if match_st.kind != IDLE then
    if hold_match then
      n_match := match_st;
    else
      n_sel := match_st;
      for s : slot_t do
        n_sel.match[s] := tags[s].written & tags[s].addr = match_st.addr;
      endfor;
      if match_st.kind = LOAD then
        -- capture in age order, so the newest store of a lane wins
        for l : lane_t do n_sel.cap_hit[l] := false; endfor;
        for k : ifl_t do
          j := (newest + 1 + k) % INFLIGHT;
          if inflight[j].valid & inflight[j].addr = match_st.addr then
            for l : lane_t do
              if inflight[j].mask[l] then
                n_sel.cap_hit[l] := true; n_sel.cap[l] := inflight[j].data[l];
              endif;
            endfor;
          endif;
        endfor;
      else
        inflight[free_ifl].valid := true;
        inflight[free_ifl].addr := match_st.addr;
        inflight[free_ifl].data := match_st.data;
        inflight[free_ifl].mask := match_st.mask;
        inflight[free_ifl].final := false;
        newest := free_ifl;
        n_sel.ifl := free_ifl;
      endif;
    endif;
  endif;

  ---------------------------------------------------------------- request intake
  if req != 0 & !hold_match & !vp then
    a := 0;
    if req <= 2 then
      n_match.kind := STORE; n_match.addr := a;
      n_match.mask[0] := true; n_match.mask[1] := req = 1;
      for l : lane_t do
        if n_match.mask[l] then
          n_match.data[l] := 1 - shadow[a][l]; shadow[a][l] := n_match.data[l];
        endif;
      endfor;
    else
      n_match.kind := LOAD; n_match.addr := a;
      for l : lane_t do n_match.need[l] := true; endfor;
      n_match.expect := shadow[a];
    endif;
  endif;

  ---------------------------------------------------------------- drain
  if drain = 1 & tags[head].written & tags[head].validated then
    for l : lane_t do
      if tags[head].mask[l] then memory[tags[head].addr][l] := sram[head][l]; endif;
    endfor;
    tags[head].written := false; tags[head].validated := false;
    tags[head].newer_validated := false; tags[head].newer_open := false;
    undefine tags[head].mask; undefine tags[head].addr;
    -- a load that chose this slot before the drain still reads it
    if !held(head) then undefine sram[head]; endif;
    advance(head); count := count - 1;
  endif;

  ---------------------------------------------------------------- VP flash and discard
  if vp then
    for s : slot_t do
      if is_open(s) then tags[s].validated := true; endif;
      tags[s].newer_validated := tags[s].newer_validated | tags[s].newer_open;
      tags[s].newer_open := false;
    endfor;
    start := tail; opened := 0;
    validated := shadow;
  elsif fault then
    -- discard the open epoch, flush the pipeline and the in-flight table, squash loads
    for s : slot_t do
      if is_open(s) then
        tags[s].written := false;
        undefine tags[s].mask; undefine tags[s].addr;
        undefine sram[s];
      endif;
    endfor;
    for s : slot_t do tags[s].newer_open := false; endfor;
    count := count - opened; tail := start; opened := 0;
    for j : ifl_t do
      inflight[j].valid := false; undefine inflight[j].slot; undefine inflight[j].addr;
      undefine inflight[j].data; undefine inflight[j].mask; undefine inflight[j].final;
    endfor;
    clear_stage(n_match); clear_stage(n_sel); clear_stage(n_read); clear_stage(n_wr);
    shadow := validated;
  endif;

  match_st := n_match; sel_st := n_sel; read_st := n_read; wr_st := n_wr;

  -- An empty table and journal look the same whatever the pointers held, so reset them
  if !inflight_busy() then newest := 0; endif;
  if count = 0 & match_st.kind = IDLE & sel_st.kind = IDLE & read_st.kind = IDLE
     & wr_st.kind = IDLE & !inflight_busy() then
    head := 0; start := 0; tail := 0;
  endif;
end;
endruleset;

invariant "at most one open entry per address"
  forall s : slot_t do forall t : slot_t do
    (s != t & tags[s].written & tags[t].written & !tags[s].validated & !tags[t].validated)
      -> tags[s].addr != tags[t].addr
  endforall endforall;


invariant "memory equals the validated image once the journal is empty"
  (count = 0 & match_st.kind = IDLE & sel_st.kind = IDLE & read_st.kind = IDLE
   & wr_st.kind = IDLE & opened = 0)
    -> forall a : addr_t do forall l : lane_t do memory[a][l] = validated[a][l]
       endforall endforall;
