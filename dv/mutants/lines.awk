function code_of(text) {
  sub(/\/\/.*/, "", text)
  return text
}

function count_of(text, character,    copy) {
  copy = text
  return gsub(character, "", copy)
}

# First "!" that is not part of "!=" or "!==".
function logical_not_at(text,    position) {
  for (position = 1; position <= length(text); position++) {
    if (substr(text, position, 1) == "!" && substr(text, position + 1, 1) != "=") {
      return position
    }
  }
  return 0
}

# First unary minus, as in "= -x" or "(-x".
function negation_at(text) {
  if (match(text, /(= |\()-[^ =]/)) return RSTART + RLENGTH - 2
  return 0
}

function applies(name, text) {
  if (kind[name] == "binary") {
    return index(text, " " from[name] " ") > 0
  }
  if (kind[name] == "token") {
    return index(text, from[name]) > 0
  }
  if (name == "drop_bitwise_not") {
    return index(text, "~") > 0
  }
  if (name == "drop_logical_not") {
    return logical_not_at(text) > 0
  }
  if (name == "drop_negation") {
    return negation_at(text) > 0
  }
  if (name == "constant_plus_one") {
    return match(text, /[0-9]+'d[0-9]+/) > 0
  }
  if (name == "invert_if") {
    return index(text, "if (") > 0
  }
  return 0
}

function mutate(name, text,    code, position, end_at, depth, literal, value, quote) {
  code = code_of(text)
  if (kind[name] == "binary") {
    position = index(code, " " from[name] " ")
    return substr(text, 1, position) to[name] substr(text, position + length(from[name]) + 1)
  }
  if (kind[name] == "token") {
    position = index(code, from[name])
    return substr(text, 1, position - 1) to[name] substr(text, position + length(from[name]))
  }
  if (name == "drop_bitwise_not") {
    position = index(code, "~")
    return substr(text, 1, position - 1) substr(text, position + 1)
  }
  if (name == "drop_logical_not") {
    position = logical_not_at(code)
    return substr(text, 1, position - 1) substr(text, position + 1)
  }
  if (name == "drop_negation") {
    position = negation_at(code)
    return substr(text, 1, position - 1) substr(text, position + 1)
  }
  if (name == "constant_plus_one") {
    match(code, /[0-9]+'d[0-9]+/)
    literal = substr(code, RSTART, RLENGTH)
    quote = index(literal, "'")
    value = substr(literal, quote + 2) + 1
    return substr(text, 1, RSTART - 1) substr(literal, 1, quote + 1) value substr(text, RSTART + RLENGTH)
  }
  if (name == "invert_if") {
    position = index(code, "if (") + 3
    depth = 0
    for (end_at = position; end_at <= length(code); end_at++) {
      if (substr(code, end_at, 1) == "(") depth++
      if (substr(code, end_at, 1) == ")") depth--
      if (depth == 0) break
    }
    return substr(text, 1, position) "!(" substr(text, position + 1, end_at - position - 1) "))" substr(text, end_at + 1)
  }
  return text
}

# CONTROL OR DATAPATH
# Conditions, flags and counters are control. Arithmetic and data packing are
# datapath, and what is left is bit logic on flags.
function class_of(code,    target) {
  if (code ~ /if \(|case \(|\?| == | != | < | > | >= |&&|\|\||!/) return "control"
  if (code ~ /(<=|=) *1'b[01] *;/) return "control"
  target = code
  sub(/^[ \t]*(assign[ \t]+)?/, "", target)
  sub(/[ \t]*(<=|=).*/, "", target)
  if (target ~ /(^|[^a-z])(valid|state|pend|hold|land|commit|enable|busy|done|start|count|ready|err|strobe|sel|refus|flag|lock|qualif|slot|frame|tag|mode|trip|freeze|req|ack|write|read|live|event)/) return "control"
  if (code ~ / [-+*] |>>|<<|= -|\(-|\{1'b/) return "datapath"
  return "control"
}

# OPERATOR LIST
FNR == NR {
  if ($0 !~ /^#/ && NF >= 3) {
    split($0, field, "\t")
    names[++operator_count] = field[1]
    kind[field[1]] = field[2]
    from[field[1]] = field[3]
    to[field[1]] = field[4]
  }
  next
}

# APPLY ONE OPERATOR
mode == "apply" {
  next
}

# CANDIDATE LINES
{
  code = code_of($0)

  if (in_block_comment) {
    if (index(code, "*/")) in_block_comment = 0
    next
  }
  if (code ~ /^[ \t]*\/\*/) {
    if (!index(code, "*/")) in_block_comment = 1
    next
  }

  # assertion and cover macros may run over several lines
  if (macro_depth > 0) {
    macro_depth += count_of(code, "\\(") - count_of(code, "\\)")
    next
  }
  if (code ~ /`UB_|assert|assume|cover|\$error|\$fatal|\$display|\$info|\$warning/) {
    macro_depth = count_of(code, "\\(") - count_of(code, "\\)")
    next
  }

  # reset values are left to the reset tests
  if (reset_indent != "") {
    if (!match(code, /^[ \t]*end/) || RLENGTH - 3 != length(reset_indent)) next
    reset_indent = ""
    if (code !~ /end else if \(/) next
  }
  if (code ~ /if \(!rst_ni\)/) {
    match(code, /^[ \t]*/)
    reset_indent = substr(code, 1, RLENGTH)
    next
  }

  if (code ~ /^[ \t]*$/) next
  if (index($0, "\t")) next
  if (code ~ /^[ \t]*(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|import|module|endmodule|function|endfunction|task|endtask|genvar|package|endpackage|`)/) next
  if (code ~ /^[ \t]*(for|while|always_ff|always_comb|always_latch|initial|generate|endgenerate|begin|end|endcase|default)([^A-Za-z0-9_]|$)/ && code !~ /^[ \t]*end else if \(/) next
  if (code ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_:]*[ \t]+[A-Za-z_][A-Za-z0-9_]*[ \t]*(\[[^]]*\][ \t]*)*;/) next
  if (code ~ /rst_ni/) next

  list = ""
  for (i = 1; i <= operator_count; i++) {
    if (applies(names[i], code)) list = list (list == "" ? "" : ",") names[i]
  }
  if (list != "") print FNR "\t" class_of(code) "\t" list
}

END {
  if (mode == "apply") print mutate(ENVIRON["OPERATOR"], ENVIRON["LINE_TEXT"])
}
