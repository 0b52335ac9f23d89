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

endpackage
