// Prefilter bucket split

  localparam int SPLIT_LITERALS = 40;
  localparam int SPLIT_BROKEN = 7;

  string split_text [SPLIT_LITERALS];
  int    split_first [SPLIT_BROKEN] = '{5, 2, 2, 20, 0, 2, 2};
  int    split_second [SPLIT_BROKEN] = '{3, 9, 7, 20, 0, 2, 2};
  int    split_third [SPLIT_BROKEN] = '{8, 6, 17, 20, 7, 2, 16};
  string split_fault [SPLIT_BROKEN] = '{"f_1 above f_2", "f_2 above f_3", "f_3 above 16", "all three above 16",
                                        "class 0 without a bucket", "class 2 without a bucket",
                                        "class 3 without a bucket"};

  // Literal n: 4 of two bytes, 12 of 4, 5 and 7 bytes, 24 of 8 to 19 bytes
  function automatic string split_literal(input int n);
    string letters;
    string text;
    int length;
    int pick;
    letters = "abcdefghijklmnopqrstuvwxyz0123456789";
    if (n < 4) length = 2;
    else if (n < 16) length = (n % 3 == 0) ? 4 : (n % 3 == 1) ? 5 : 7;
    else length = 8 + n % 12;
    text = "";
    for (int i = 0; i < length; i++) begin
      pick = (7 * n + 11 * i + i * i) % 36;
      text = {text, letters.substr(pick, pick)};
    end
    return text;
  endfunction

  // LOAD the image with its split fields replaced, and expect BAD_COUNT
  task automatic split_load_broken(input ppk_ruleset rs, input int f);
    logic [63:0] image;
    bit [255:0] header;
    logic [31:0] word;
    image = IMAGE_AREA;
    header = tb_image_header(rs);
    word = header[159:128];
    word[30:16] = {5'(split_third[f]), 5'(split_second[f]), 5'(split_first[f])};
    tb_note($sformatf("LOAD with %s: f_1 %0d, f_2 %0d, f_3 %0d", split_fault[f], split_first[f],
                      split_second[f], split_third[f]));
    for (int b = 0; b < rs.image_size() / 32; b++) u_mem.write_word(image + 32 * b, rs.image_beat(b), '1);
    u_mem.write32(image + 16, word);
    reg_write(sl_reg(0, SL_IMAGE_LO), image[31:0]);
    reg_write(sl_reg(0, SL_IMAGE_HI), image[63:32]);
    reg_write(sl_reg(0, SL_IMAGE_LEN), 32'(rs.image_size()));
    reg_write(sl_reg(0, SL_LIT_REGION), 32'd5 | (32'(rs.lit_words()) << 16));
    reg_write(sl_reg(0, SL_RULE_REGION), 32'd7 | (32'(rs.rule_words()) << 16));
    reg_write(sl_reg(0, SL_CMD), SLOT_CMD_LOAD);
    tb_wait_load(0, rs, LOAD_BAD_COUNT, tb_slot_epoch[0]);
  endtask

  // Broken splits are refused, and an uneven legal one finds every literal
  task automatic test_bucket_split();
    ppk_ruleset rs;
    bit [255:0] header;
    string text;
    int order [SPLIT_LITERALS];
    int position;
    int swap;
    int other;
    int jobs = 12;
    int first_job;
    int job;
    longint unsigned total;
    tb_cycle_limit = 800000;
    tb_memory_stress();
    tb_init(2, 5);

    // Build literals of classes 0, 2 and 3
    rs = new(32'h5B17_0004);
    for (int n = 0; n < SPLIT_LITERALS; n++) begin
      split_text[n] = split_literal(n);
      tb_rule1(rs, 100 + n, LIT_EXACT, split_text[n]);
    end
    text = tb_build(rs, "split ruleset");
    if (text != "") begin
      tb_error($sformatf("builder refused the split ruleset: %s", text));
      return;
    end
    header = tb_image_header(rs);
    tb_note($sformatf("split ruleset: f_1 %0d, f_2 %0d, f_3 %0d, classes present %0d%0d%0d%0d", header[148:144],
                      header[153:149], header[158:154], header[207], header[223], header[239], header[255]));
    if (!header[207] || header[223] || !header[239] || !header[255] || header[148:144] == 0 ||
        header[148:144] != header[153:149] || header[158:154] <= header[153:149] || header[158:154] >= 16)
      tb_error("split ruleset: expected classes 0, 2 and 3 present, each with buckets, and class 1 with none");

    // Refuse every broken split
    for (int f = 0; f < SPLIT_BROKEN; f++) split_load_broken(rs, f);

    tb_note("LOAD of the uneven split");
    tb_load(0, rs);
    if (tb_slot_state[0] != SLOT_ACTIVE) begin
      tb_error("split ruleset: no jobs run, because the slot did not load");
      return;
    end

    // Plant every literal in each job, in a new order each time, one at the job's start
    tb_note($sformatf("%0d jobs over 4 flows, each holding all %0d literals", jobs, SPLIT_LITERALS));
    first_job = int'(tb_job_serial % JOBS);
    for (int n = 0; n < SPLIT_LITERALS; n++) order[n] = n;
    for (int i = 0; i < jobs; i++) begin
      for (int n = SPLIT_LITERALS - 1; n > 0; n--) begin
        other = $urandom_range(n, 0);
        swap = order[n];
        order[n] = order[other];
        order[other] = swap;
      end
      tb_random_payload(1500, "abcdefghijklmnopqrstuvwxyz0123456789");
      position = (i % 3 == 0) ? 0 : $urandom_range(20, 1);
      for (int n = 0; n < SPLIT_LITERALS; n++) begin
        text = split_text[order[n]];
        tb_plant(text, position);
        position += text.len() + $urandom_range(16, 0);
      end
      submit_next(i % 2, 3300 + i % 4, 0, i < 4, 256);
    end
    tb_drain(400000, "split jobs");

    total = 0;
    for (int j = first_job; j < first_job + jobs; j++) total += job_match_count[j % JOBS];
    tb_note($sformatf("%0d matches in %0d jobs", total, jobs));
    if (total < longint'(jobs * SPLIT_LITERALS))
      tb_error($sformatf("split jobs: %0d matches, below the %0d planted", total, jobs * SPLIT_LITERALS));
  endtask
