// Consecutive xorshift32 states do not repeat within its period of
// 2^32 - 1, so every word drawn in one test is distinct.
function automatic logic [31:0] draw();
  sample_state = xorshift32(sample_state);
  return sample_state;
endfunction

function automatic int unsigned bank_of(input int unsigned index);
  return (index >> HK_STEER_AW) & (HK_LANES - 1);
endfunction

function automatic logic [HK_STEER_AW-1:0] bank_addr_of(input int unsigned index);
  return HK_STEER_AW'(index);
endfunction

// ---------------------------------------------------------------------------
// STEERING RAM PINS
// ---------------------------------------------------------------------------
logic [HK_LANES-1:0]                  ram_en;
logic [HK_LANES-1:0]                  ram_we;
logic [HK_LANES-1:0][HK_STEER_AW-1:0] ram_addr;
logic [HK_LANES-1:0][           31:0] ram_wdata;

for (genvar k = 0; k < HK_LANES; k++) begin : g_pins
  assign ram_en[k]    = env.u_dut.u_spec.g_bank[k].u_ram.en_i;
  assign ram_we[k]    = env.u_dut.u_spec.g_bank[k].u_ram.we_i;
  assign ram_addr[k]  = env.u_dut.u_spec.g_bank[k].u_ram.addr_i;
  assign ram_wdata[k] = env.u_dut.u_spec.g_bank[k].u_ram.wdata_i;
end

// Pins from before rst_n falls until the next rising edge. At every
// change, and at the edge itself, addr_i and wdata_i must hold their
// values and en_i and we_i must not rise, so that a reset can only drop
// a RAM access, never turn it into another one. The first fault of each
// bank is printed.
int unsigned                watch_events;
logic        [HK_LANES-1:0] watch_faulted;
bit                         watch_done;

function automatic void compare_pins(input logic [HK_LANES-1:0] en_before,
                                     input logic [HK_LANES-1:0] we_before,
                                     input logic [HK_LANES-1:0][HK_STEER_AW-1:0] addr_held,
                                     input logic [HK_LANES-1:0][31:0] wdata_held,
                                     input longint unsigned edge_time, input string what);
  for (int unsigned k = 0; k < HK_LANES; k++) begin
    string faults;
    faults = "";
    if (ram_addr[k] !== addr_held[k]) begin
      faults = {faults, $sformatf(" addr_i %h to %h", addr_held[k], ram_addr[k])};
    end
    if (ram_wdata[k] !== wdata_held[k]) begin
      faults = {faults, $sformatf(" wdata_i %h to %h", wdata_held[k], ram_wdata[k])};
    end
    if (!(ram_en[k] === 1'b0 || (ram_en[k] === 1'b1 && en_before[k] === 1'b1))) begin
      faults = {faults, $sformatf(" en_i %b to %b", en_before[k], ram_en[k])};
    end
    if (!(ram_we[k] === 1'b0 || (ram_we[k] === 1'b1 && we_before[k] === 1'b1))) begin
      faults = {faults, $sformatf(" we_i %b to %b", we_before[k], ram_we[k])};
    end
    if (faults != "" && !watch_faulted[k]) begin
      watch_faulted[k] = 1'b1;
      env.check(1'b0, $sformatf(
                "%s: steering bank %0d pins %0d ps before the edge:%s",
                what,
                k,
                edge_time - $time,
                faults
                ));
    end
  end
endfunction

task automatic watch_pins(input longint unsigned edge_time, input string what);
  logic [HK_LANES-1:0] en_before;
  logic [HK_LANES-1:0] we_before;
  logic [HK_LANES-1:0][HK_STEER_AW-1:0] addr_held;
  logic [HK_LANES-1:0][31:0] wdata_held;
  en_before = ram_en;
  we_before = ram_we;
  addr_held = ram_addr;
  wdata_held = ram_wdata;
  watch_events = 0;
  watch_faulted = '0;
  forever begin
    @(ram_en or ram_we or ram_addr or ram_wdata or posedge env.clk);
    if (env.clk) break;
    watch_events++;
    compare_pins(en_before, we_before, addr_held, wdata_held, edge_time, what);
    en_before = ram_en;
    we_before = ram_we;
  end
  // the values that the edge samples
  compare_pins(en_before, we_before, addr_held, wdata_held, edge_time, what);
  watch_done = 1'b1;
endtask

logic [31:0] steer_copy[HK_STEER_WORDS];

// Every steering word must read as loaded, except the word of a write that
// the reset cut (cut_in_steering). The interface leaves that word undefined,
// so it may hold the old word, the new word or any other, and is only noted.
task automatic read_steering(input bit cut_in_steering, input int unsigned cut_index,
                             input logic [31:0] cut_word, input string what);
  int unsigned mismatches;
  env.reg_write(REG_TAB_ADDR, 32'h0001_0000);
  mismatches = 0;
  for (int unsigned k = 0; k < HK_STEER_WORDS; k++) begin
    logic [31:0] data;
    env.reg_read(REG_TAB_DATA, data);
    if (cut_in_steering && k == cut_index) begin
      env.note($sformatf(
               "%s: steering word %0d reads %h, %s (old %h, new %h), any value accepted",
               what,
               k,
               data,
               data == steer_copy[k] ? "the old word" : data == cut_word ? "the new word" :
                   "neither word",
               steer_copy[k],
               cut_word
               ));
      continue;
    end
    if (data !== steer_copy[k]) begin
      mismatches++;
      if (mismatches <= ReportLimit) begin
        env.check(1'b0, $sformatf(
                  "%s: steering word %0d (bank %0d, address %h) reads %h, loaded %h",
                  what,
                  k,
                  bank_of(
                      k
                  ),
                  bank_addr_of(
                      k
                  ),
                  data,
                  steer_copy[k]
                  ));
      end
    end
  end
  env.check(mismatches == 0, $sformatf(
            "%s: %0d of %0d steering words kept through the reset, %0d changed",
            what,
            HK_STEER_WORDS - mismatches - (cut_in_steering ? 1 : 0),
            HK_STEER_WORDS - (cut_in_steering ? 1 : 0),
            mismatches
            ));
endtask
