function add(name, class, text, replacement) {
  operators[++count] = name
  classes[name] = class
  texts[name] = text
  replacements[name] = replacement
}

BEGIN {
  # control logic
  add("eq", "control", " == ", " != ")
  add("ne", "control", " != ", " == ")
  add("lt", "control", " < ", " <= ")
  add("gt", "control", " > ", " >= ")
  add("ge", "control", " >= ", " > ")
  add("and_logic", "control", " && ", " || ")
  add("or_logic", "control", " || ", " && ")
  add("not_logic", "control", "!", "")
  add("true", "control", "1'b1", "1'b0")
  add("false", "control", "1'b0", "1'b1")

  # datapath
  add("add", "data", " + ", " - ")
  add("sub", "data", " - ", " + ")
  add("and", "data", " & ", " | ")
  add("or", "data", " | ", " & ")
  add("xor", "data", " ^ ", " & ")
  add("invert", "data", "~", "")
  add("fill_zero", "data", "'0", "'1")
  add("fill_one", "data", "'1", "'0")
}

# sets found_at and found_length for the first use of an operator in code
function find(code, name) {
  found_length = length(texts[name])
  if (name == "not_logic") {
    found_at = match(code, /![A-Za-z_(]/)
    found_length = 1
  } else if (name == "invert") {
    found_at = match(code, /~[A-Za-z_(]/)
    found_length = 1
  } else {
    found_at = index(code, texts[name])
  }
  return found_at > 0
}

FNR == 1 {
  skipped_depth = 0
}

{
  trimmed = $0
  sub(/^[ \t]+/, "", trimmed)
  code = trimmed
  sub(/\/\/.*/, "", code)
}

# assertions and other simulation-only code
code ~ /^`ifndef[ \t]+SYNTHESIS/ {
  skipped_depth++
  next
}

skipped_depth > 0 {
  if (code ~ /^`if/) skipped_depth++
  else if (code ~ /^`endif/) skipped_depth--
  next
}

# declarations, loop headers and directives carry widths and bounds, not logic
code == "" || code ~ /^`/ || code ~ /^\$/ {
  next
}

code ~ /^(module|endmodule|parameter|localparam|input|output|inout|typedef|import|logic|wire|bit|int|genvar|function|task|for|initial|assert|assume|cover|property|sequence)([^A-Za-z0-9_]|$)/ {
  next
}

mode == "list" {
  for (i = 1; i <= count; i++) {
    name = operators[i]
    if (find(code, name)) print FILENAME "\t" FNR "\t" name "\t" classes[name]
  }
}

mode == "apply" && FNR == target {
  if (!find(code, operator)) {
    print "operator " operator " not found on line " target > "/dev/stderr"
    exit 1
  }
  mutated = substr(trimmed, 1, found_at - 1) replacements[operator] \
    substr(trimmed, found_at + found_length)
  print trimmed "\t" mutated "\t" operator
  applied = 1
}

END {
  if (mode == "apply" && !applied) exit 1
}
