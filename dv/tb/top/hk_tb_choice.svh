// Each program has an initial block of its own, which waits for good unless
// +test names the program. Its long body so stays at the top of the block,
// where Verilator splits it into functions that compile in parallel.
event never;
bit started = 1'b0;

function automatic bit chosen(input string name);
  string test;
  bit    match;
  match   = $value$plusargs("test=%s", test) != 0 && test == name;
  started = started || match;
  return match;
endfunction

// a name of no program here fails the run
initial begin
  string test = "";
  #1;
  if (!started) begin
    void'($value$plusargs("test=%s", test));
    env.check(1'b0, $sformatf("+test=%s names a program of this build", test));
    env.finish();
  end
end
