// Word reader of the Icarus netlist benches

string line;
integer position;

// Icarus compares a string character with a byte, not with a one-letter string
function automatic logic blank(input integer at);
  return line[at] == 8'd32 || line[at] == 8'd9 || line[at] == 8'd10 || line[at] == 8'd13;
endfunction

function automatic string next_word();
  integer start;
  while (position < line.len() && blank(position)) position = position + 1;
  if (position >= line.len() || line[position] == 8'd35) return "";
  start = position;
  while (position < line.len() && !blank(position)) position = position + 1;
  return line.substr(start, position - 1);
endfunction

function automatic integer hex_value(input string text);
  if (text.len() > 2 && text.substr(0, 1) == "0x") text = text.substr(2, text.len() - 1);
  return text.atohex();
endfunction

function automatic integer decimal_value(input string text);
  if (text.len() > 2 && text.substr(0, 1) == "0x") return hex_value(text);
  return text.atoi();
endfunction
