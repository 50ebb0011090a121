// AXI4 memory model

module ppk_axi_mem #(
  parameter int PAGES = 8192,
  parameter int RD_SLOTS = 128,
  parameter int WR_SLOTS = 64,
  parameter int W_BEATS = 512,
  parameter int LOG_SIZE = 65536
) (
  input  logic         clk,
  input  logic         rst_n,

  input  logic         awvalid,
  output logic         awready,
  input  logic [5:0]   awid,
  input  logic [63:0]  awaddr,
  input  logic [7:0]   awlen,
  input  logic [2:0]   awsize,
  input  logic [1:0]   awburst,
  input  logic [3:0]   awcache,
  input  logic [2:0]   awprot,
  input  logic         wvalid,
  output logic         wready,
  input  logic [255:0] wdata,
  input  logic [31:0]  wstrb,
  input  logic         wlast,
  output logic         bvalid,
  input  logic         bready,
  output logic [5:0]   bid,
  output logic [1:0]   bresp,
  input  logic         arvalid,
  output logic         arready,
  input  logic [5:0]   arid,
  input  logic [63:0]  araddr,
  input  logic [7:0]   arlen,
  input  logic [2:0]   arsize,
  input  logic [1:0]   arburst,
  input  logic [3:0]   arcache,
  input  logic [2:0]   arprot,
  output logic         rvalid,
  input  logic         rready,
  output logic [5:0]   rid,
  output logic [255:0] rdata,
  output logic [1:0]   rresp,
  output logic         rlast
);

  localparam int DIR_SIZE = 2 * PAGES;
  localparam int PAGE_WORDS = 128;

  // Settings that tests change
  int          rd_lat_min = 4;
  int          rd_lat_max = 40;
  int          wr_lat_min = 2;
  int          wr_lat_max = 30;
  int          ar_ready_pct = 70;
  int          aw_ready_pct = 70;
  int          w_ready_pct = 70;
  int          r_valid_pct = 80;
  int          b_valid_pct = 80;
  // Ready read bursts, and write responses, of different IDs in random order
  bit          reorder = 1;
  bit          reorder_responses = 1;
  bit          interleave = 1;
  // Write data becomes visible when its response is sent, the latest point AXI allows,
  // and memory never written reads as a fixed pattern rather than zero
  bit          commit_on_b = 1;
  bit          garbage_fill = 1;
  // Write data of a burst answered with an error is dropped unless keep_failed_writes is set
  bit          keep_failed_writes = 0;

  // Status seen by tests
  longint unsigned now = 0;
  int          errors = 0;
  int          rd_pending = 0;
  int          wr_pending = 0;
  int          rd_bursts = 0;
  int          wr_bursts = 0;
  int          rd_err_bursts = 0;
  int          wr_err_bursts = 0;

  // Sparse store
  bit [255:0]  store [PAGES*PAGE_WORDS];
  bit [51:0]   dir_page [DIR_SIZE];
  bit          dir_used [DIR_SIZE];
  int          dir_slot [DIR_SIZE];
  int          pages_used = 0;
  int          page_words = PAGE_WORDS;

  // Error injection by address range, each rule for a number of bursts (-1 unlimited)
  localparam int ERR_RULES = 32;
  longint unsigned err_lo [ERR_RULES];
  longint unsigned err_hi [ERR_RULES];
  int          err_kind [ERR_RULES];
  logic [1:0]  err_resp [ERR_RULES];
  int          err_left [ERR_RULES];
  bit          err_beats [ERR_RULES];
  int          rd_fail_after = 0;
  logic [1:0]  rd_fail_resp = 2'b10;
  int          wr_fail_after = 0;
  logic [1:0]  wr_fail_resp = 2'b10;

  // Read bursts into a range held back, each block of rd_hold_block bytes until
  // rd_hold_count of its bursts are in or rd_hold_wait cycles pass without another, then
  // returned together. A count of 0 holds every burst until release_reads.
  bit          rd_hold_on = 0;
  longint unsigned rd_hold_lo;
  longint unsigned rd_hold_hi;
  longint unsigned rd_hold_block = 1024;
  int          rd_hold_count = 0;
  int          rd_hold_wait = 0;
  bit          rd_held [RD_SLOTS];
  longint unsigned rd_held_at [RD_SLOTS];
  int          rd_groups_full = 0;
  int          rd_groups_timed = 0;
  // Serve read beats of a different ID from the last beat whenever one is due
  bit          rd_alternate = 0;
  logic [5:0]  rd_last_id = '0;
  int          rd_id_switches = 0;

  // One write response held back until a test gives its cycle
  bit          hold_armed = 0;
  longint unsigned hold_lo;
  longint unsigned hold_hi;
  logic [1:0]  hold_resp;
  int          hold_slot = -1;
  longint unsigned hold_taken = 0;

  // Read bursts
  bit          rd_valid [RD_SLOTS];
  logic [5:0]  rd_id [RD_SLOTS];
  logic [63:0] rd_addr [RD_SLOTS];
  int          rd_len [RD_SLOTS];
  int          rd_beat [RD_SLOTS];
  longint unsigned rd_due [RD_SLOTS];
  int unsigned rd_seq [RD_SLOTS];
  logic [1:0]  rd_resp [RD_SLOTS];
  longint unsigned rd_err_lo [RD_SLOTS];
  longint unsigned rd_err_hi [RD_SLOTS];
  int          rd_log [RD_SLOTS];
  int unsigned rd_id_issued [64];
  int unsigned rd_id_done [64];
  int          rd_current = -1;
  int unsigned rd_order = 0;
  // Range of the rule that error_for matched, when only its beats fail
  bit          err_hit_beats = 0;
  longint unsigned err_hit_lo = 0;
  longint unsigned err_hit_hi = 0;

  // Write addresses in arrival order, write beats, write responses
  logic [5:0]  aw_id [WR_SLOTS];
  logic [63:0] aw_addr [WR_SLOTS];
  int          aw_len [WR_SLOTS];
  int          aw_head = 0;
  int          aw_count = 0;
  logic [255:0] wb_data [W_BEATS];
  logic [31:0] wb_strb [W_BEATS];
  bit          wb_last [W_BEATS];
  int          wb_head = 0;
  int          wb_count = 0;
  bit          b_valid [WR_SLOTS];
  logic [5:0]  b_id [WR_SLOTS];
  logic [63:0] b_addr [WR_SLOTS];
  int          b_len [WR_SLOTS];
  logic [1:0]  b_resp [WR_SLOTS];
  longint unsigned b_due [WR_SLOTS];
  int unsigned b_seq [WR_SLOTS];
  logic [255:0] b_data [WR_SLOTS*8];
  logic [31:0] b_strb [WR_SLOTS*8];
  int unsigned b_id_issued [64];
  int unsigned b_id_done [64];
  int          b_current = -1;

  // Transfer logs for latency measurement, with the cycles the first and last read beats
  // were taken
  longint unsigned rlog_addr [LOG_SIZE];
  int          rlog_len [LOG_SIZE];
  logic [5:0]  rlog_id [LOG_SIZE];
  longint unsigned rlog_accept [LOG_SIZE];
  longint unsigned rlog_first [LOG_SIZE];
  longint unsigned rlog_last [LOG_SIZE];
  int          rlog_count = 0;
  longint unsigned wlog_addr [LOG_SIZE];
  int          wlog_len [LOG_SIZE];
  logic [5:0]  wlog_id [LOG_SIZE];
  longint unsigned wlog_accept [LOG_SIZE];
  longint unsigned wlog_present [LOG_SIZE];
  int          wlog_count = 0;
  longint unsigned aw_since = 0;

  // Held-valid checks
  bit          ar_held = 0;
  logic [81:0] ar_held_bits;
  bit          aw_held = 0;
  logic [81:0] aw_held_bits;
  bit          w_held = 0;
  logic [288:0] w_held_bits;

  initial begin
    for (int i = 0; i < DIR_SIZE; i++) dir_used[i] = 0;
    for (int i = 0; i < ERR_RULES; i++) err_left[i] = 0;
  end

  // Store access

  function automatic logic [31:0] mix32(input longint unsigned value);
    logic [63:0] x;
    x = value ^ 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 29)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 32)) * 64'h94D0_49BB_1331_11EB;
    return x[31:0] ^ x[63:32];
  endfunction

  function automatic logic [255:0] fill_word(input longint unsigned word_addr);
    logic [255:0] word;
    word = '0;
    if (garbage_fill)
      for (int i = 0; i < 8; i++) word[32*i+:32] = mix32({word_addr[60:0], 3'(i)});
    return word;
  endfunction

  function automatic int find_page(input longint unsigned page, input bit create);
    int h;
    h = int'(mix32(page) % DIR_SIZE);
    for (int probe = 0; probe < DIR_SIZE; probe++) begin
      if (!dir_used[h]) begin
        if (!create) return -1;
        if (pages_used >= PAGES) begin
          $error("ppk_axi_mem: out of pages at page 0x%0h", page);
          errors++;
          return -1;
        end
        dir_used[h] = 1;
        dir_page[h] = page[51:0];
        dir_slot[h] = pages_used;
        for (int w = 0; w < page_words; w++)
          store[pages_used*PAGE_WORDS+w] = fill_word({page, 7'(w)});
        pages_used++;
        return dir_slot[h];
      end
      if (dir_page[h] == page[51:0]) return dir_slot[h];
      h = (h + 1) % DIR_SIZE;
    end
    return -1;
  endfunction

  function automatic logic [255:0] read_word(input longint unsigned addr);
    int slot;
    slot = find_page(addr >> 12, 0);
    if (slot < 0) return fill_word(addr >> 5);
    return store[slot*PAGE_WORDS+int'(addr[11:5])];
  endfunction

  function automatic void write_word(input longint unsigned addr, input logic [255:0] data,
                                     input logic [31:0] strb);
    int slot;
    int index;
    logic [255:0] mask;
    slot = find_page(addr >> 12, 1);
    if (slot < 0) return;
    index = slot * PAGE_WORDS + int'(addr[11:5]);
    for (int b = 0; b < 32; b++) mask[8*b+:8] = {8{strb[b]}};
    store[index] = (store[index] & ~mask) | (data & mask);
  endfunction

  // Up to eight bytes at any address, touching one or two words
  function automatic logic [63:0] read_span(input longint unsigned addr, input int count);
    logic [511:0] pair;
    int words;
    words = (int'(addr[4:0]) + count > 32) ? 2 : 1;
    pair = '0;
    for (int w = 0; w < words; w++) pair[256*w+:256] = read_word((addr & ~64'd31) + 32 * w);
    pair = pair >> (8 * addr[4:0]);
    return pair[63:0];
  endfunction

  function automatic void write_span(input longint unsigned addr, input logic [63:0] value,
                                     input int count);
    logic [511:0] data;
    logic [63:0] strb;
    int words;
    words = (int'(addr[4:0]) + count > 32) ? 2 : 1;
    data = 512'(value) << (8 * addr[4:0]);
    strb = ((64'd1 << count) - 64'd1) << addr[4:0];
    for (int w = 0; w < words; w++)
      write_word((addr & ~64'd31) + 32 * w, data[256*w+:256], strb[32*w+:32]);
  endfunction

  function automatic logic [7:0] read8(input longint unsigned addr);
    logic [63:0] value;
    value = read_span(addr, 1);
    return value[7:0];
  endfunction

  function automatic void write8(input longint unsigned addr, input logic [7:0] value);
    write_span(addr, 64'(value), 1);
  endfunction

  function automatic logic [31:0] read32(input longint unsigned addr);
    logic [63:0] value;
    value = read_span(addr, 4);
    return value[31:0];
  endfunction

  function automatic void write32(input longint unsigned addr, input logic [31:0] value);
    write_span(addr, 64'(value), 4);
  endfunction

  function automatic logic [63:0] read64(input longint unsigned addr);
    return read_span(addr, 8);
  endfunction

  function automatic void write64(input longint unsigned addr, input logic [63:0] value);
    write_span(addr, value, 8);
  endfunction

  function automatic void fill(input longint unsigned addr, input longint unsigned len,
                               input logic [7:0] value);
    longint unsigned a;
    longint unsigned stop;
    logic [31:0] strb;
    a = addr & ~64'd31;
    stop = addr + len;
    while (a < stop) begin
      strb = '1;
      if (a < addr) strb = strb << (addr - a);
      if (a + 32 > stop) strb = strb & ((32'd1 << (stop - a)) - 32'd1);
      write_word(a, {32{value}}, strb);
      a += 32;
    end
  endfunction

  // Error injection

  function automatic void add_error(input longint unsigned lo, input longint unsigned hi,
                                    input int kind, input logic [1:0] resp, input int count);
    for (int i = 0; i < ERR_RULES; i++)
      if (err_left[i] == 0) begin
        err_lo[i] = lo;
        err_hi[i] = hi;
        err_kind[i] = kind;
        err_resp[i] = resp;
        err_left[i] = count;
        err_beats[i] = 0;
        return;
      end
    $error("ppk_axi_mem: no free error rule");
    errors++;
  endfunction

  // A read rule whose error is given only on the beats that overlap the range, so that
  // the beats before and after it in the burst return OKAY
  function automatic void add_beat_error(input longint unsigned lo, input longint unsigned hi,
                                         input logic [1:0] resp, input int count);
    for (int i = 0; i < ERR_RULES; i++)
      if (err_left[i] == 0) begin
        err_lo[i] = lo;
        err_hi[i] = hi;
        err_kind[i] = 0;
        err_resp[i] = resp;
        err_left[i] = count;
        err_beats[i] = 1;
        return;
      end
    $error("ppk_axi_mem: no free error rule");
    errors++;
  endfunction

  function automatic void clear_errors();
    for (int i = 0; i < ERR_RULES; i++) err_left[i] = 0;
    rd_fail_after = 0;
    wr_fail_after = 0;
  endfunction

  function automatic logic [1:0] error_for(input longint unsigned addr, input int len,
                                           input bit is_write);
    longint unsigned last;
    last = addr + 32 * (len + 1);
    err_hit_beats = 0;
    if (!is_write && rd_fail_after > 0) begin
      rd_fail_after--;
      if (rd_fail_after == 0) return rd_fail_resp;
    end
    if (is_write && wr_fail_after > 0) begin
      wr_fail_after--;
      if (wr_fail_after == 0) return wr_fail_resp;
    end
    for (int i = 0; i < ERR_RULES; i++)
      if (err_left[i] != 0 && (err_kind[i] == 2 || err_kind[i] == int'(is_write))
          && addr < err_hi[i] && last > err_lo[i]) begin
        if (err_left[i] > 0) err_left[i]--;
        err_hit_beats = err_beats[i] && !is_write;
        err_hit_lo = err_lo[i];
        err_hit_hi = err_hi[i];
        return err_resp[i];
      end
    return 2'b00;
  endfunction

  // Hold the response of the next write burst into a range
  function automatic void hold_response(input longint unsigned lo, input longint unsigned hi,
                                        input logic [1:0] resp);
    hold_lo = lo;
    hold_hi = hi;
    hold_resp = resp;
    hold_slot = -1;
    hold_taken = 0;
    hold_armed = 1;
  endfunction

  // Present the held response at the edge after the given cycle
  function automatic bit release_response(input longint unsigned at);
    if (hold_slot < 0) return 0;
    b_due[hold_slot] = at;
    return 1;
  endfunction

  // Hold read bursts into [lo, hi), see rd_hold_on
  function automatic void hold_reads(input longint unsigned lo, input longint unsigned hi,
                                     input longint unsigned block, input int count, input int wait_cycles);
    rd_hold_lo = lo;
    rd_hold_hi = hi;
    rd_hold_block = block;
    rd_hold_count = count;
    rd_hold_wait = wait_cycles;
    rd_groups_full = 0;
    rd_groups_timed = 0;
    rd_hold_on = 1;
  endfunction

  // Return every held burst, from the next cycle on, and hold no more
  function automatic void release_reads();
    rd_hold_on = 0;
    for (int i = 0; i < RD_SLOTS; i++)
      if (rd_valid[i] && rd_held[i]) begin
        rd_held[i] = 0;
        rd_due[i] = now + 1;
      end
  endfunction

  // Release the held bursts of one block together
  function automatic void release_block(input longint unsigned block);
    longint unsigned due;
    due = now + longint'(draw(rd_lat_min, rd_lat_max));
    for (int i = 0; i < RD_SLOTS; i++)
      if (rd_valid[i] && rd_held[i] && rd_addr[i] / rd_hold_block == block) begin
        rd_held[i] = 0;
        rd_due[i] = due;
      end
  endfunction

  // Count the held bursts of a block, and leave the cycle the newest arrived in
  // rd_held_newest, because Icarus takes no output port of a function
  longint unsigned rd_held_newest;

  function automatic int held_in_block(input longint unsigned block);
    int count;
    count = 0;
    rd_held_newest = 0;
    for (int i = 0; i < RD_SLOTS; i++)
      if (rd_valid[i] && rd_held[i] && rd_addr[i] / rd_hold_block == block) begin
        count++;
        if (rd_held_at[i] > rd_held_newest) rd_held_newest = rd_held_at[i];
      end
    return count;
  endfunction

  // Settings

  function automatic void set_latency(input int rd_min, input int rd_max, input int wr_min,
                                      input int wr_max);
    rd_lat_min = rd_min;
    rd_lat_max = rd_max;
    wr_lat_min = wr_min;
    wr_lat_max = wr_max;
  endfunction

  function automatic void set_pressure(input int ready_pct, input int valid_pct);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_valid_pct = valid_pct;
    b_valid_pct = valid_pct;
  endfunction

  function automatic bit chance(input int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic int draw(input int lo, input int hi);
    return (hi > lo) ? int'($urandom_range(hi, lo)) : lo;
  endfunction

  function automatic void protocol_error(input string text);
    $error("ppk_axi_mem: %s", text);
    errors++;
  endfunction

  // Check the manager's address channel fields
  function automatic void check_address(input string channel, input logic [63:0] addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst, input logic [3:0] cache,
                                        input logic [2:0] prot);
    if ((^{addr, len, size, burst, cache, prot}) === 1'bx)
      protocol_error($sformatf("%s with unknown fields at 0x%0h", channel, addr));
    if (size != 3'd5)
      protocol_error($sformatf("%s size %0d at 0x%0h, expected 5", channel, size, addr));
    if (burst != 2'b01)
      protocol_error($sformatf("%s burst type %0d at 0x%0h, expected INCR", channel, burst, addr));
    if (addr[4:0] != 0)
      protocol_error($sformatf("%s address 0x%0h not beat aligned", channel, addr));
    if (len > 8'd7 || int'(addr[7:0]) + 32 * (int'(len) + 1) > 256)
      protocol_error($sformatf("%s at 0x%0h length %0d crosses 256 bytes", channel, addr, len + 1));
    if (cache != 4'b0011)
      protocol_error($sformatf("%s cache 0x%0h at 0x%0h, expected 0x3", channel, cache, addr));
    if (prot != 3'b000)
      protocol_error($sformatf("%s prot %0d at 0x%0h, expected 0", channel, prot, addr));
  endfunction

  function automatic void reset_state();
    for (int i = 0; i < RD_SLOTS; i++) rd_valid[i] = 0;
    for (int i = 0; i < RD_SLOTS; i++) rd_held[i] = 0;
    for (int i = 0; i < WR_SLOTS; i++) b_valid[i] = 0;
    for (int i = 0; i < 64; i++) begin
      rd_id_issued[i] = 0;
      rd_id_done[i] = 0;
      b_id_issued[i] = 0;
      b_id_done[i] = 0;
    end
    rd_current = -1;
    b_current = -1;
    hold_slot = -1;
    hold_armed = 0;
    aw_count = 0;
    wb_count = 0;
    rd_pending = 0;
    wr_pending = 0;
    ar_held = 0;
    aw_held = 0;
    w_held = 0;
  endfunction

  // Read address
  task automatic accept_read();
    int slot;
    slot = -1;
    for (int i = 0; i < RD_SLOTS; i++)
      if (!rd_valid[i]) begin
        slot = i;
        break;
      end
    check_address("read", araddr, arlen, arsize, arburst, arcache, arprot);
    rd_valid[slot] = 1;
    rd_id[slot] = arid;
    rd_addr[slot] = araddr;
    rd_len[slot] = int'(arlen);
    rd_beat[slot] = 0;
    rd_due[slot] = now + longint'(draw(rd_lat_min, rd_lat_max));
    rd_held[slot] = 0;
    if (rd_hold_on && araddr >= rd_hold_lo && araddr < rd_hold_hi) begin
      rd_held[slot] = 1;
      rd_held_at[slot] = now;
      rd_due[slot] = '1;
      if (rd_hold_count > 0 && held_in_block(araddr / rd_hold_block) >= rd_hold_count) begin
        release_block(araddr / rd_hold_block);
        rd_groups_full++;
      end
    end
    rd_seq[slot] = rd_id_issued[arid];
    rd_id_issued[arid]++;
    rd_resp[slot] = error_for(araddr, int'(arlen), 0);
    rd_err_lo[slot] = 0;
    rd_err_hi[slot] = '1;
    if (err_hit_beats) begin
      rd_err_lo[slot] = err_hit_lo;
      rd_err_hi[slot] = err_hit_hi;
    end
    if (rd_resp[slot] != 2'b00) rd_err_bursts++;
    rd_log[slot] = rlog_count % LOG_SIZE;
    rlog_addr[rd_log[slot]] = araddr;
    rlog_len[rd_log[slot]] = int'(arlen);
    rlog_id[rd_log[slot]] = arid;
    rlog_accept[rd_log[slot]] = now;
    rlog_first[rd_log[slot]] = 0;
    rlog_last[rd_log[slot]] = 0;
    rlog_count++;
    rd_pending++;
    rd_bursts++;
  endtask

  // Choose the next read burst among those due and first of their ID
  function automatic int pick_read();
    int chosen;
    int seen;
    chosen = -1;
    seen = 0;
    for (int i = 0; i < RD_SLOTS; i++)
      if (rd_valid[i] && rd_due[i] <= now && rd_seq[i] == rd_id_done[rd_id[i]]) begin
        seen++;
        if (chosen < 0) chosen = i;
        else if (rd_alternate && rd_id[chosen] == rd_last_id && rd_id[i] != rd_last_id) chosen = i;
        else if (rd_alternate && rd_id[chosen] != rd_last_id && rd_id[i] == rd_last_id) continue;
        else if (reorder && $urandom_range(seen - 1, 0) == 0) chosen = i;
        else if (!reorder && rd_due[i] < rd_due[chosen]) chosen = i;
      end
    return chosen;
  endfunction

  // Response of the next beat of a read burst
  function automatic logic [1:0] beat_resp(input int slot);
    longint unsigned beat_addr;
    beat_addr = rd_addr[slot] + 32 * rd_beat[slot];
    if (beat_addr < rd_err_hi[slot] && beat_addr + 32 > rd_err_lo[slot]) return rd_resp[slot];
    return 2'b00;
  endfunction

  function automatic int pick_response();
    int chosen;
    int seen;
    chosen = -1;
    seen = 0;
    for (int i = 0; i < WR_SLOTS; i++)
      if (b_valid[i] && b_due[i] <= now && b_seq[i] == b_id_done[b_id[i]]) begin
        seen++;
        if (chosen < 0) chosen = i;
        else if (reorder_responses && $urandom_range(seen - 1, 0) == 0) chosen = i;
        else if (!reorder_responses && b_due[i] < b_due[chosen]) chosen = i;
      end
    return chosen;
  endfunction

  function automatic void commit_write(input int slot);
    for (int beat = 0; beat <= b_len[slot]; beat++)
      write_word(b_addr[slot] + 32 * beat, b_data[slot*8+beat], b_strb[slot*8+beat]);
  endfunction

  // Pair the oldest write address with its beats
  task automatic take_write();
    int slot;
    int len;
    int beat_index;
    len = aw_len[aw_head];
    if (wb_count < len + 1) return;
    slot = -1;
    for (int i = 0; i < WR_SLOTS; i++)
      if (!b_valid[i]) begin
        slot = i;
        break;
      end
    if (slot < 0) return;
    for (int beat = 0; beat <= len; beat++) begin
      beat_index = (wb_head + beat) % W_BEATS;
      if (wb_last[beat_index] != (beat == len))
        protocol_error($sformatf("write at 0x%0h has wlast %0d on beat %0d of %0d",
                                 aw_addr[aw_head], wb_last[beat_index], beat, len + 1));
      b_data[slot*8+beat] = wb_data[beat_index];
      b_strb[slot*8+beat] = wb_strb[beat_index];
    end
    wb_head = (wb_head + len + 1) % W_BEATS;
    wb_count -= len + 1;
    b_valid[slot] = 1;
    b_id[slot] = aw_id[aw_head];
    b_addr[slot] = aw_addr[aw_head];
    b_len[slot] = len;
    b_resp[slot] = error_for(aw_addr[aw_head], len, 1);
    if (b_resp[slot] != 2'b00) wr_err_bursts++;
    b_due[slot] = now + longint'(draw(wr_lat_min, wr_lat_max));
    if (hold_armed && aw_addr[aw_head] < hold_hi && aw_addr[aw_head] + 32 * (len + 1) > hold_lo) begin
      b_resp[slot] = hold_resp;
      if (hold_resp != 2'b00) wr_err_bursts++;
      b_due[slot] = '1;
      hold_slot = slot;
      hold_armed = 0;
    end
    b_seq[slot] = b_id_issued[aw_id[aw_head]];
    b_id_issued[aw_id[aw_head]]++;
    if (!commit_on_b && (b_resp[slot] == 2'b00 || keep_failed_writes)) commit_write(slot);
    aw_head = (aw_head + 1) % WR_SLOTS;
    aw_count--;
  endtask

  always @(posedge clk) now <= now + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      rlast <= 0;
      rid <= '0;
      rresp <= '0;
      rdata <= '0;
      bid <= '0;
      bresp <= '0;
    end else begin
      // Check held valids
      if (ar_held && (!arvalid || {araddr, arlen, arid, arsize, arburst, arcache, arprot} != ar_held_bits))
        protocol_error("read address dropped or changed before arready");
      if (aw_held && (!awvalid || {awaddr, awlen, awid, awsize, awburst, awcache, awprot} != aw_held_bits))
        protocol_error("write address dropped or changed before awready");
      if (w_held && (!wvalid || {wdata, wstrb, wlast} != w_held_bits))
        protocol_error("write data dropped or changed before wready");
      if ((^{arvalid, awvalid, wvalid, rready, bready}) === 1'bx)
        protocol_error($sformatf("unknown valid or ready from the manager (%b)",
                                 {arvalid, awvalid, wvalid, rready, bready}));

      // Address and data handshakes
      if (arvalid && arready) accept_read();
      if (awvalid && awready) begin
        check_address("write", awaddr, awlen, awsize, awburst, awcache, awprot);
        aw_id[(aw_head + aw_count) % WR_SLOTS] = awid;
        aw_addr[(aw_head + aw_count) % WR_SLOTS] = awaddr;
        aw_len[(aw_head + aw_count) % WR_SLOTS] = int'(awlen);
        wlog_addr[wlog_count % LOG_SIZE] = awaddr;
        wlog_len[wlog_count % LOG_SIZE] = int'(awlen);
        wlog_id[wlog_count % LOG_SIZE] = awid;
        wlog_accept[wlog_count % LOG_SIZE] = now;
        wlog_present[wlog_count % LOG_SIZE] = aw_held ? aw_since : now;
        wlog_count++;
        aw_count++;
        wr_pending++;
        wr_bursts++;
      end
      if (wvalid && wready) begin
        wb_data[(wb_head + wb_count) % W_BEATS] = wdata;
        wb_strb[(wb_head + wb_count) % W_BEATS] = wstrb;
        wb_last[(wb_head + wb_count) % W_BEATS] = wlast;
        wb_count++;
      end
      ar_held = arvalid && !arready;
      ar_held_bits = {araddr, arlen, arid, arsize, arburst, arcache, arprot};
      if (awvalid && !awready && !aw_held) aw_since = now;
      aw_held = awvalid && !awready;
      aw_held_bits = {awaddr, awlen, awid, awsize, awburst, awcache, awprot};
      w_held = wvalid && !wready;
      w_held_bits = {wdata, wstrb, wlast};

      // Release held blocks that waited long enough
      if (rd_hold_on && rd_hold_wait > 0)
        for (int i = 0; i < RD_SLOTS; i++)
          if (rd_valid[i] && rd_held[i]) begin
            void'(held_in_block(rd_addr[i] / rd_hold_block));
            if (now >= rd_held_newest + longint'(rd_hold_wait)) begin
              release_block(rd_addr[i] / rd_hold_block);
              rd_groups_timed++;
            end
          end

      // Read data beat taken
      if (rvalid && rready) begin
        if (rid != rd_last_id) rd_id_switches++;
        rd_last_id = rid;
        if (rd_beat[rd_current] == 0) rlog_first[rd_log[rd_current]] = now;
        rd_beat[rd_current]++;
        if (rd_beat[rd_current] > rd_len[rd_current]) begin
          rlog_last[rd_log[rd_current]] = now;
          rd_valid[rd_current] = 0;
          rd_id_done[rd_id[rd_current]]++;
          rd_pending--;
          rd_current = -1;
        end else if (interleave) begin
          rd_current = -1;
        end
      end

      // Write response taken
      if (bvalid && bready) begin
        if (b_current == hold_slot) begin
          hold_taken = now;
          hold_slot = -1;
        end
        if (commit_on_b && (b_resp[b_current] == 2'b00 || keep_failed_writes)) commit_write(b_current);
        b_valid[b_current] = 0;
        b_id_done[b_id[b_current]]++;
        wr_pending--;
        b_current = -1;
      end

      if (aw_count > 0) take_write();

      // Next read beat
      if (!(rvalid && !rready)) begin
        if (rd_pending > 0 && !(rd_current >= 0 && rd_beat[rd_current] > 0 && !interleave))
          rd_current = pick_read();
        if (rd_current >= 0 && chance(r_valid_pct)) begin
          rvalid <= 1;
          rid <= rd_id[rd_current];
          rresp <= beat_resp(rd_current);
          rdata <= read_word(rd_addr[rd_current] + 32 * rd_beat[rd_current]);
          rlast <= (rd_beat[rd_current] == rd_len[rd_current]);
        end else begin
          rvalid <= 0;
          if (rd_current >= 0 && rd_beat[rd_current] == 0) rd_current = -1;
        end
      end

      // Next write response
      if (!(bvalid && !bready)) begin
        if (wr_pending > 0 && b_current < 0) b_current = pick_response();
        if (b_current >= 0 && chance(b_valid_pct)) begin
          bvalid <= 1;
          bid <= b_id[b_current];
          bresp <= b_resp[b_current];
        end else begin
          bvalid <= 0;
          b_current = -1;
        end
      end

      // Address and data readiness
      arready <= (rd_pending < RD_SLOTS - 1) && chance(ar_ready_pct);
      awready <= (aw_count < WR_SLOTS - 2) && (wr_pending < WR_SLOTS - 2) && chance(aw_ready_pct);
      wready <= (wb_count < W_BEATS - 2) && chance(w_ready_pct);
    end
  end

endmodule
