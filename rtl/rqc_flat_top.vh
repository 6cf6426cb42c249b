// Envelope offset of pulse sample n under the flat-top rule, for a module
// that declares COUNT_W: the first half plays, sample h = L >> 1 holds for the
// flat count, then the rest plays
function automatic [11:0] envelope_offset;
  input [COUNT_W-1:0] n;
  input [10:0] half;
  input [12:0] hold_end;
  input [11:0] flat;
  reg [COUNT_W-1:0] after;
  begin
    after = n - {2'b00, flat};
    if (n < {3'b000, half}) begin
      envelope_offset = n[11:0];
    end else if (n < {1'b0, hold_end}) begin
      envelope_offset = {1'b0, half};
    end else begin
      envelope_offset = after[11:0];
    end
  end
endfunction
