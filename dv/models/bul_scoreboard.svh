// Ring record scoreboards

class bul_ring_scoreboard;
  string name;
  record_type_e record_type;
  int errors = 0;
  int checked = 0;
  int matched = 0;
  int gaps = 0;
  longint next_seq = 0;
  longint start_seq = 0;
  longint earlier_seq = -1;
  bit started = 1;

  function new(string name, record_type_e record_type);
    this.name = name;
    this.record_type = record_type;
  endfunction

  function void error(string message);
    errors++;
    $display("ERROR %s: %s", name, message);
  endfunction

  // Start counting again after a reset or ring restart
  // Records numbered before the restart point may still leave the ring's FIFO
  // first, so they are accepted in order until the first later record
  function void restart(longint first_seq = 0);
    next_seq = first_seq;
    start_seq = first_seq;
    earlier_seq = -1;
    started = 0;
    gaps = 0;
  endfunction

  // Check the header and sequence of one record, return its gap
  function int check_header(record_t record);
    record_header_t header;
    int gap;
    header = record_header_t'(record[63:0]);
    checked++;
    if (header.record_type != record_type)
      error($sformatf("record type %0h, expected %0h", header.record_type, record_type));
    if (!started && longint'(header.seq_number) < start_seq) begin
      if (longint'(header.seq_number) <= earlier_seq)
        error($sformatf("sequence %0d repeats or goes back (earlier record %0d)", header.seq_number,
                        earlier_seq));
      earlier_seq = longint'(header.seq_number);
      return 0;
    end
    started = 1;
    if (longint'(header.seq_number) < next_seq)
      error($sformatf("sequence %0d repeats or goes back (next %0d)", header.seq_number, next_seq));
    gap = int'(longint'(header.seq_number) - next_seq);
    if (gap > 0) gaps += gap;
    next_seq = longint'(header.seq_number) + 1;
    return gap;
  endfunction

  // Compare the missing sequence numbers with the ring's drop count
  function void check_drops(longint dropped, longint next_sequence);
    longint trailing;
    trailing = next_sequence - next_seq;
    if (trailing < 0 || gaps + trailing != dropped)
      error($sformatf(
            "%0d numbers missing between records and %0d after them, DROPPED reads %0d",
            gaps,
            trailing,
            dropped
            ));
  endfunction

  // Compare a record with its prediction, sequence number excluded
  function void compare(record_t seen, record_t expected, string what);
    record_t mask;
    mask = '1;
    mask[31:0] = '0;
    if ((seen & mask) !== (expected & mask)) begin
      error($sformatf("%s differs", what));
      for (int w = 0; w < 8; w++)
      if (seen[w*64+:64] !== expected[w*64+:64] && !(w == 0 && seen[63:32] === expected[63:32]))
        $display(
            "%s:   word %0d seen %016h expected %016h", name, w, seen[w*64+:64], expected[w*64+:64]
        );
    end else begin
      matched++;
    end
  endfunction
endclass
