// Legal directory entry: an owner names exactly one core, and an invalid
// entry names none
function automatic entry_legal;
  input [TAG_ENTRY_W-1:0] entry;
  reg [NUM_CORES-1:0] sharers;
  begin
    sharers = entry[E_SHARERS_LSB+:NUM_CORES];
    entry_legal = (entry[E_VALID] || (sharers == {NUM_CORES{1'b0}} && !entry[E_OWNER]))
        && (!entry[E_OWNER] || (sharers != {NUM_CORES{1'b0}}
                                && (sharers & (sharers - 1'b1)) == {NUM_CORES{1'b0}}));
  end
endfunction

function automatic word_legal;
  input [SET_WORD_W-1:0] word;
  integer w;
  begin
    word_legal = 1'b1;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (!entry_legal(word[w*TAG_ENTRY_W+:TAG_ENTRY_W])) word_legal = 1'b0;
    end
  end
endfunction
