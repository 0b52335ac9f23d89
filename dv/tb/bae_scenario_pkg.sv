// Scenario file parsing shared by the testbenches
package bae_scenario_pkg;

  // Words of one line, up to a comment
  function automatic void split(input string line, output string words[$]);
    int start = -1;

    words = {};
    for (int i = 0; i <= line.len(); i++) begin
      byte  character = (i < line.len()) ? line.getc(i) : 8'd32;
      logic blank = character inside {8'd9, 8'd10, 8'd13, 8'd32} || character == "#";

      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) begin
        start = i;
      end
      if (character == "#") break;
    end
  endfunction

  function automatic bit is_digits(input string text, input bit hex);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte character = text.getc(i);
      if (!(character inside {["0" : "9"]} ||
            (hex && (character inside {["a" : "f"], ["A" : "F"]})))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Decimal, or hexadecimal with 0x
  function automatic int number(input string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x") begin
      if (!is_digits(text.substr(2, text.len() - 1), 1'b1))
        $fatal(1, "scenario: bad number %s", text);
      return text.substr(2, text.len() - 1).atohex();
    end
    if (text.len() > 1 && text.getc(0) == "-") return -number(text.substr(1, text.len() - 1));
    if (!is_digits(text, 1'b0)) $fatal(1, "scenario: bad number %s", text);
    return text.atoi();
  endfunction

  // Hexadecimal, 0x optional
  function automatic int hex_number(input string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x") text = text.substr(2, text.len() - 1);
    if (!is_digits(text, 1'b1)) $fatal(1, "scenario: bad hex number %s", text);
    return text.atohex();
  endfunction

  function automatic void expect_words(input string words[$], input int count);
    if (words.size() != count) begin
      $fatal(1, "scenario: %s takes %0d fields, got %0d", words[0], count - 1, words.size() - 1);
    end
  endfunction

  // Queued after the entries of the same cycle, so a cycle keeps file order
  function automatic void insert_timed(ref int cycles[$], ref string texts[$], input int at,
                                       input string text);
    int position = cycles.size();

    while (position > 0 && cycles[position-1] > at) position--;
    cycles.insert(position, at);
    texts.insert(position, text);
  endfunction

  function automatic void check_build(input string words[$], input bit small_build);
    expect_words(words, 2);
    if (words[1] != (small_build ? "small" : "large")) begin
      $fatal(1, "scenario: build %s on the %s testbench", words[1], small_build ? "small" : "large");
    end
  endfunction

  // Length, bus timing, preloads and timed events, which every testbench reads
  // the same way. Flips are deposited in the middle of their own cycle, and
  // every other event is taken half a cycle early.
  class scenario_schedule;
    int    total_cycles = -1;
    int    i2c_timing   [$];
    int    preload_bank [$];
    int    preload_item [$];
    int    preload_value[$];
    int    event_cycle  [$];
    string event_text   [$];
    int    flip_cycle   [$];
    string flip_text    [$];
    string flip_kinds   [$];

    function new(input string kinds[$]);
      flip_kinds = kinds;
    endfunction

    // Kept in file order within a cycle
    function void add_event(input int at, input string text);
      string words[$];
      bit    flip = 1'b0;

      split(text, words);
      foreach (flip_kinds[k]) if (words.size() > 1 && words[0] == flip_kinds[k]) flip = 1'b1;
      if (flip) insert_timed(flip_cycle, flip_text, at, text);
      else insert_timed(event_cycle, event_text, at, text);
    endfunction

    // 0 for an item that the testbench reads itself
    function bit read_item(input string words[$]);
      case (words[0])
        "cycles": begin
          expect_words(words, 2);
          total_cycles = number(words[1]);
        end

        "i2c_timing": begin
          expect_words(words, 5);
          i2c_timing = {number(words[1]), number(words[2]), number(words[3]), number(words[4])};
        end

        "preload": begin
          expect_words(words, 4);
          preload_bank.push_back(number(words[1]));
          preload_item.push_back(number(words[2]));
          preload_value.push_back(hex_number(words[3]));
        end

        "event": begin
          string text;

          if (words.size() < 3) $fatal(1, "scenario: event without a kind");
          text = words[2];
          for (int i = 3; i < words.size(); i++) text = {text, " ", words[i]};
          if (number(words[1]) < 0) $fatal(1, "scenario: event before cycle 0");
          add_event(number(words[1]), text);
        end

        // Checked by the model only
        "expect": ;

        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    function bit next_flip(input int cycle, output string text);
      if (flip_cycle.size() == 0 || flip_cycle[0] > cycle) return 1'b0;
      void'(flip_cycle.pop_front());
      text = flip_text.pop_front();
      return 1'b1;
    endfunction

    function bit next_event(input int cycle, output string text);
      if (event_cycle.size() == 0 || event_cycle[0] != cycle) return 1'b0;
      void'(event_cycle.pop_front());
      text = event_text.pop_front();
      return 1'b1;
    endfunction
  endclass

endpackage
