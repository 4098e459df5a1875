function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  return text
}

function code_part(text, position) {
  position = index(text, "//")
  return position ? substr(text, 1, position - 1) : text
}

# Named as control when the last word is a control word, or when a control word and no data word
# appear. Stage suffixes do not count.
function control_name(name, count, list, i, control, data) {
  name = tolower(name)
  gsub(/\[[^]]*\]/, "", name)
  sub(/.*\./, "", name)
  sub(/_([qd]|w[0-9]|a[0-9])$/, "", name)
  count = split(name, list, "_")
  if (list[count] ~ CONTROL_WORDS) return 1
  for (i = 1; i <= count; i++) {
    if (list[i] ~ CONTROL_WORDS) control = 1
    if (list[i] ~ DATA_WORDS) data = 1
  }
  return control && !data
}

# Closing parenthesis that matches the one at start, or 0 if it is on a later line.
function closing_paren(text, start, depth, i, c) {
  depth = 0
  for (i = start; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == "(") depth++
    else if (c == ")" && --depth == 0) return i
  }
  return 0
}

# Token guards, so that && is not taken for &, <= for <, +: for +, and so on.
function token_ok(op, before, after) {
  if (op == "==") return before !~ /[=!<>]/ && after != "="
  if (op == "!=") return after != "="
  if (op == "&&" || op == "||") return 1
  if (op == "&") return before != "&" && after !~ /[&=]/
  if (op == "|") return before != "|" && after !~ /[|=]/
  if (op == "^") return after != "=" && before != "~" && after != "~"
  if (op == "+") return before != "+" && after !~ /[+:=]/
  if (op == "-") return before != "-" && after !~ /[-:>=]/
  if (op == "<") return before != "<" && after !~ /[<=]/
  if (op == "<=") return before != "<"
  if (op == ">") return before !~ /[->=]/ && after !~ /[>=]/
  if (op == ">=") return before != ">"
  if (op == "1'b0" || op == "1'b1") return before !~ /[0-9A-Za-z_]/
  if (op == "'0" || op == "'1") return before !~ /[0-9A-Za-z_]/ && after !~ /[0-9A-Za-z_]/
  return 0
}

# Earliest of the space-separated tokens in columns first..last, outside square brackets.
# Sets FOUND_AT and FOUND_TOKEN.
function find_token(text, first, last, tokens, count, list, i, j, c, depth) {
  count = split(tokens, list, " ")
  depth = 0
  FOUND_AT = 0
  for (i = 1; i <= last; i++) {
    c = substr(text, i, 1)
    if (c == "[") depth++
    else if (c == "]") depth--
    if (i < first || depth != 0) continue
    for (j = 1; j <= count; j++) {
      if (substr(text, i, length(list[j])) != list[j]) continue
      if (!token_ok(list[j], substr(text, i - 1, 1), substr(text, i + length(list[j]), 1))) continue
      FOUND_AT = i
      FOUND_TOKEN = list[j]
      return i
    }
  }
  return 0
}

function replace_at(text, position, size, with) {
  return substr(text, 1, position - 1) with substr(text, position + size)
}

# One row per line and operator: file, line, operator, kind, old text, new text
function emit(op, kind, new_text) {
  if (new_text == OLD || seen[op] || (RESET_LINE && kind == "data")) return
  seen[op] = 1
  printf "%s\t%d\t%s\t%s\t%s\t%s\n", FILE, LINE, op, kind, OLD, new_text
}

# Token swap in the first region that holds one.
function swap(op, tokens, pairs, count, list, i, r, with) {
  count = split(pairs, list, " ")
  for (r = 1; r <= REGIONS; r++) {
    if (!find_token(OLD, FIRST[r], LAST[r], tokens)) continue
    for (i = 1; i < count; i += 2) if (list[i] == FOUND_TOKEN) with = list[i + 1]
    emit(op, decision(FOUND_TOKEN) ? "control" : KIND[r],
         replace_at(OLD, FOUND_AT, length(FOUND_TOKEN), with))
    return
  }
}

# Drops "&& term" or "|| term" where the term is a plain signal, field or bit.
function drop_term(r, text, rest, offset, term) {
  for (r = 1; r <= REGIONS; r++) {
    offset = FIRST[r]
    text = substr(OLD, offset, LAST[r] - offset + 1)
    while (match(text, /[ \t]*(&&|\|\|)[ \t]*!?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*/)) {
      term = substr(text, RSTART, RLENGTH)
      rest = substr(text, RSTART + RLENGTH)
      if (rest ~ /^[ \t]*($|\)|;|\|\|)/ || (term ~ /&&/ && rest ~ /^[ \t]*&&/)) {
        emit("drop_term", "control", replace_at(OLD, offset + RSTART - 1, RLENGTH, ""))
        return
      }
      offset += RSTART + RLENGTH - 1
      text = rest
    }
  }
}

# A decimal literal, or a named constant after an operator, moved by one.
function off_by_one(r, text, offset, value, name) {
  for (r = 1; r <= REGIONS; r++) {
    text = substr(OLD, FIRST[r], LAST[r] - FIRST[r] + 1)
    if (match(text, /(^|[^0-9A-Za-z_'.])[0-9]+([^0-9A-Za-z_']|$)/)) {
      offset = FIRST[r] + RSTART - 1
      value = substr(text, RSTART, RLENGTH)
      match(value, /[0-9]+/)
      offset += RSTART - 1
      if (!in_brackets(offset)) {
        emit("off_by_one", compared(offset) ? "control" : KIND[r],
             replace_at(OLD, offset, RLENGTH, substr(value, RSTART, RLENGTH) + 1))
        return
      }
    }
    if (match(text, /(==|!=|<|>|\+|-)[ \t]*[A-Z][A-Z0-9_]+([^A-Za-z0-9_'({]|$)/)) {
      name = substr(text, RSTART, RLENGTH)
      match(name, /[A-Z][A-Z0-9_]+/)
      offset = FIRST[r] + index(substr(text, 1), name) - 1 + RSTART - 1
      if (!in_brackets(offset)) {
        emit("off_by_one", compared(offset) ? "control" : KIND[r],
             replace_at(OLD, offset, RLENGTH, "(" substr(name, RSTART, RLENGTH) " + 1)"))
        return
      }
    }
  }
}

# A comparison or logical operator decides, whatever the target holds.
function decision(token) {
  return token ~ /^(==|!=|<|<=|>|>=|&&|\|\|)$/
}

function compared(position, before) {
  before = substr(OLD, 1, position - 1)
  sub(/[ \t]+$/, "", before)
  return before ~ /(==|!=|<|<=|>|>=)$/
}

# Control: a target named or declared as a valid, enable, select, pointer, count, state or single bit,
# or a boolean expression that is not a select. Data: every other value.
function target_kind(rest, base, indices) {
  if (control_name(TARGET)) return "control"
  base = TARGET
  sub(/\[.*/, "", base)
  sub(/\..*/, "", base)
  if (TARGET !~ /\./ && (base in PACKED)) {
    indices = gsub(/\[/, "[", TARGET)
    if (PACKED[base] ~ /_e$/ || PACKED[base] ~ CONTROL_WIDTHS) return "control"
    if (PACKED[base] !~ /_t$/ && indices >= DIMENSIONS[base]) return "control"
  }
  rest = substr(CODE, RHS_FIRST)
  if (index(rest, "?")) return "data"
  if (rest ~ /![^=]/ || find_token(CODE, RHS_FIRST, length(CODE), "&& || == != <= >= < >"))
    return "control"
  return "data"
}

# Packed width or type of every declared name, and how many indices reach a single bit.
function declare(code, type, name, dimensions) {
  gsub(/\(\*[^*]*\*\)/, "", code)
  if (match(code, /^[ \t]*((input|output|inout)[ \t]+)?(var[ \t]+)?(logic|wire|reg|bit)([ \t]+signed)?[ \t]*/)) {
    code = substr(code, RLENGTH + 1)
    type = ""
    if (match(code, /^(\[[^]]*\][ \t]*)+/)) {
      type = substr(code, 1, RLENGTH)
      code = substr(code, RLENGTH + 1)
    }
  } else if (match(code, /^[ \t]*((input|output|inout)[ \t]+)?[a-z_][a-z0-9_]*_[te][ \t]+/)) {
    type = trim(substr(code, 1, RLENGTH))
    sub(/.*[ \t]/, "", type)
    code = substr(code, RLENGTH + 1)
    if (match(code, /^(\[[^]]*\][ \t]*)+/)) code = substr(code, RLENGTH + 1)
  } else {
    return
  }
  if (!match(code, /^[A-Za-z_][A-Za-z0-9_]*/)) return
  name = substr(code, 1, RLENGTH)
  code = substr(code, RLENGTH + 1)
  dimensions = gsub(/\[/, "[", type)
  if (match(code, /^[ \t]*(\[[^]]*\][ \t]*)+/)) dimensions += gsub(/\[/, "[", code)
  PACKED[name] = type
  DIMENSIONS[name] = dimensions
}

function in_brackets(position, i, c, depth) {
  depth = 0
  for (i = 1; i < position; i++) {
    c = substr(OLD, i, 1)
    if (c == "[") depth++
    else if (c == "]") depth--
  }
  return depth != 0
}

# Inverts the if condition, or the select of a whole-line ternary.
function invert_condition(question, condition, start) {
  if (COND_CLOSED) {
    emit("invert_condition", "control",
         substr(OLD, 1, COND_FIRST - 1) "!(" substr(OLD, COND_FIRST, COND_LAST - COND_FIRST + 1) ")" \
         substr(OLD, COND_LAST + 1))
    return
  }
  if (!RHS_FIRST || CONTINUED) return
  question = index(substr(OLD, RHS_FIRST), "?")
  if (!question) return
  question += RHS_FIRST - 1
  condition = substr(OLD, RHS_FIRST, question - RHS_FIRST)
  if (condition ~ /[()]/ && condition !~ /^[ \t]*\(.*\)[ \t]*$/) return
  start = RHS_FIRST + match(condition, /[^ \t]/) - 1
  emit("invert_condition", "control",
       substr(OLD, 1, start - 1) "!(" trim(condition) ") " substr(OLD, question))
}

function stuck_enable() {
  if (!COND_CLOSED) return
  emit("stuck_enable", "control", substr(OLD, 1, COND_FIRST - 1) "1'b1" substr(OLD, COND_LAST + 1))
}

# A plain copy of a data value takes its complement.
function invert_operand(operand, base) {
  if (CONTINUED || !RHS_FIRST || KIND[REGIONS] != "data") return
  operand = substr(CODE, RHS_FIRST)
  if (!match(operand, /^[ \t]*[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*(\.[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*)*[ \t]*;[ \t]*$/))
    return
  base = trim(operand)
  sub(/[;[].*/, "", base)
  sub(/\..*/, "", base)
  if (base ~ /^[A-Z0-9_]+$/) return
  if ((base in PACKED) && index(operand, "[") == 0 && DIMENSIONS[base] > gsub(/\[/, "[", PACKED[base])) return
  emit("invert_operand", "data", substr(OLD, 1, RHS_FIRST - 1) " ~" trim(operand))
}

function words(text, word, count) {
  text = " " text " "
  count = 0
  while (match(text, "[^A-Za-z0-9_]" word "[^A-Za-z0-9_]")) {
    count++
    text = substr(text, RSTART + RLENGTH - 1)
  }
  return count
}

# Drops the last label of a shared item, or takes the label of the next item of the same case.
function swap_case_item(labels, other, at) {
  if (!CASE_ITEM) return
  labels = CASE_LABELS[LINE]
  if (index(labels, ",")) {
    at = length(labels)
    while (substr(labels, at, 1) != ",") at--
    other = substr(labels, 1, at - 1)
  } else {
    other = CASE_NEXT[LINE]
  }
  if (other == "") return
  emit("swap_case_item", "control", replace_at(OLD, CASE_AT[LINE], length(labels), other))
}

# A generate if whose condition runs over several lines: true when the line that ends the
# condition opens a named block.
function generate_condition(n, last) {
  for (last = n; last < n + 8 && last <= FNR; last++) {
    if (code_part(TEXT[last]) ~ /begin[ \t]*:/) return 1
    if (code_part(TEXT[last]) ~ /(begin|;)[ \t]*$/) return 0
  }
  return 0
}

function add_region(first, last, kind) {
  if (first > last) return
  REGIONS++
  FIRST[REGIONS] = first
  LAST[REGIONS] = last
  KIND[REGIONS] = kind
}

# Assignment after column start: sets RHS_FIRST and the target name.
function statement_at(start, rest, target, at) {
  rest = substr(CODE, start)
  if (match(rest, /^[ \t]*(assign|(end[ \t]+)?else)[ \t]+/)) {
    start += RLENGTH
    rest = substr(CODE, start)
  }
  if (match(rest, /^[ \t]*return[ \t]+/)) {
    TARGET = FUNCTION_NAME
    RHS_FIRST = start + RLENGTH
    return 1
  }
  if (!match(rest, /^[ \t]*[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*(\.[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*)*[ \t]*(<=|=)/))
    return 0
  target = substr(rest, RSTART, RLENGTH)
  at = start + RLENGTH
  if (substr(CODE, at, 1) == "=") return 0
  sub(/[ \t]*<?=$/, "", target)
  TARGET = trim(target)
  RHS_FIRST = at
  return 1
}

BEGIN {
  CONTROL_WIDTHS = "POINTER|COUNT|STATE|PHASE|SLOT|WAY_|INDEX|CREDIT|QUIET"
  CONTROL_WORDS = "^(valid|ready|enable|en|load|write|read|fire|hit|hits|full|empty|pointer|count|state|phase|kill|done|mark|change|match|select|wanted|kept|take|found|flag|flags|duplicate|pending|requested|acknowledged|close|is|answers|superseded|evicted|rst|n|release|stall|grant|busy|error|reject|accept|overfill|rewalk|unknown|malformed|first|bypass|forced|restricted|zero|over|window|end|cycle|push|pop|held|started|gap|active|idle|second|last|sent|overflow|increase|positive|exceed|breach|allow|block|walking|due|owned|present)$"
  DATA_WORDS = "^(data|row|rows|address|value|sum|carry|product|products|price|quantity|notional|leaves|entry|record|image|digits|figures|header|payload|level|time|sequence|id|reason)$"
}

{ TEXT[FNR] = $0 }

END {
  # Pass 1: module header, functions, case blocks and their items
  header = 0
  cases = 0
  for (n = 1; n <= FNR; n++) {
    code = code_part(TEXT[n])
    declare(code)
    if (code ~ /^[ \t]*module[ \t]/) header = 1
    SKIP[n] = header
    if (header && code ~ /^[ \t]*\)[ \t]*;/) header = 0
    if (code ~ /(^|[ \t])case[ \t]*\(/ || code ~ /(^|[ \t])case[zx]?[ \t]*\(/) {
      stack[++cases] = n
      continue
    }
    if (code ~ /^[ \t]*endcase/) {
      cases--
      continue
    }
    if (cases > 0 && match(code, /^[ \t]*[A-Za-z0-9_']+([ \t]*,[ \t]*[A-Za-z0-9_']+)*[ \t]*:/) \
        && substr(code, RLENGTH + 1, 1) != ":") {
      labels = substr(code, 1, RLENGTH - 1)
      at = match(labels, /[^ \t]/)
      labels = trim(labels)
      if (labels == "default") continue
      ITEM_CASE[n] = stack[cases]
      CASE_LABELS[n] = labels
      CASE_AT[n] = at
      if (last_item[stack[cases]]) CASE_NEXT[last_item[stack[cases]]] = labels
      else first_item[stack[cases]] = n
      last_item[stack[cases]] = n
    }
  }
  # The last item of a case takes the label of the one before it.
  for (n = 1; n <= FNR; n++) {
    if (!(n in ITEM_CASE) || CASE_NEXT[n] != "") continue
    for (m = n - 1; m >= 1; m--) {
      if ((m in ITEM_CASE) && ITEM_CASE[m] == ITEM_CASE[n]) {
        CASE_NEXT[n] = CASE_LABELS[m]
        break
      }
    }
    if (index(CASE_NEXT[n], ",")) CASE_NEXT[n] = trim(substr(CASE_NEXT[n], 1, index(CASE_NEXT[n], ",") - 1))
  }

  # Pass 2: regions and faults of every logic line
  open_statement = 0
  open_condition = 0
  for (LINE = 1; LINE <= FNR; LINE++) {
    OLD = TEXT[LINE]
    CODE = code_part(OLD)
    REGIONS = 0
    COND_CLOSED = 0
    RHS_FIRST = 0
    CONTINUED = 0
    CASE_ITEM = 0
    TARGET = ""
    split("", seen)
    if (SKIP[LINE] || trim(CODE) == "") continue

    # Elaboration checks hold no logic.
    if (generate_open) {
      if (CODE ~ /begin/) generate_open = 0
      continue
    }

    # Integer functions size the structure at elaboration and hold no logic.
    if (CODE ~ /^[ \t]*function[ \t]+(automatic[ \t]+)?int[ \t]/) constant_function = 1
    if (constant_function) {
      if (CODE ~ /endfunction/) constant_function = 0
      continue
    }
    if (match(CODE, /^[ \t]*function[ \t].*[A-Za-z0-9_][ \t]*\(/)) {
      FUNCTION_NAME = substr(CODE, 1, RLENGTH - 1)
      sub(/.*[^A-Za-z0-9_]/, "", FUNCTION_NAME)
    }
    if (CODE ~ /^[ \t]*\./ || CODE ~ /\$error/ || CODE ~ /^[ \t]*(for|while|function)[ \t(]/) {
      open_statement = 0
      open_condition = 0
      continue
    }
    body_last = length(CODE)

    # The asynchronous reset branch: its condition is not a fault site, and neither is the reset
    # value of a data register, which is never read before a write.
    RESET_LINE = 0
    RESET_COND = 0
    if (reset_depth > 0) {
      if (reset_depth == 1 && CODE ~ /^[ \t]*end([^A-Za-z0-9_]|$)/) {
        reset_depth = 0
      } else {
        RESET_LINE = 1
        reset_depth += words(CODE, "begin") - words(CODE, "end")
      }
    }
    if (CODE ~ /^[ \t]*if[ \t]*\([ \t]*![ \t]*(async_)?rst_n[ \t]*\)/) {
      if (CODE ~ /begin[ \t]*$/) {
        reset_depth = 1
        continue
      }
      RESET_LINE = 1
      RESET_COND = 1
    }

    if (open_condition) {
      CONTINUED = 1
      add_region(match(CODE, /[^ \t]/), body_last, "control")
      depth_now = 0
      for (i = 1; i <= length(CODE); i++) {
        c = substr(CODE, i, 1)
        if (c == "(") depth_now++
        if (c == ")") depth_now--
      }
      open_depth += depth_now
      if (open_depth <= 0) open_condition = 0
      if (CODE ~ /begin[ \t]*:[ \t]*g_/) REGIONS = 0
    } else if (open_statement) {
      CONTINUED = 1
      add_region(match(CODE, /[^ \t]/), body_last, open_kind)
      if (CODE ~ /;[ \t]*$/) open_statement = 0
    } else if (match(CODE, /^[ \t]*(end[ \t]+)?(else[ \t]+)?if[ \t]*\(/)) {
      if (CODE ~ /begin[ \t]*:/ || code_part(TEXT[LINE + 1]) ~ /^[ \t]*begin[ \t]*:/) continue
      if (generate_condition(LINE)) {
        generate_open = 1
        continue
      }
      COND_FIRST = RSTART + RLENGTH
      close_at = closing_paren(CODE, COND_FIRST - 1)
      if (close_at) {
        COND_CLOSED = !RESET_COND
        COND_LAST = close_at - 1
        if (!RESET_COND) add_region(COND_FIRST, COND_LAST, "control")
        if (statement_at(close_at + 1)) {
          add_region(RHS_FIRST, body_last, target_kind())
          if (CODE !~ /;[ \t]*$/) {
            open_statement = 1
            open_kind = KIND[REGIONS]
          }
        }
      } else {
        add_region(COND_FIRST, body_last, "control")
        open_condition = 1
        open_depth = 0
        for (i = COND_FIRST - 1; i <= length(CODE); i++) {
          c = substr(CODE, i, 1)
          if (c == "(") open_depth++
          if (c == ")") open_depth--
        }
      }
    } else if (LINE in ITEM_CASE) {
      CASE_ITEM = 1
      if (statement_at(CASE_AT[LINE] + length(CASE_LABELS[LINE]) + 1))
        add_region(RHS_FIRST, body_last, target_kind())
    } else if (statement_at(1)) {
      kind = target_kind()
      add_region(RHS_FIRST, body_last, kind)
      if (CODE !~ /;[ \t]*$/) {
        open_statement = 1
        open_kind = kind
      }
    } else {
      continue
    }

    # Fixed operator list, in this order
    invert_condition()
    stuck_enable()
    swap("swap_equality", "== !=", "== != != ==")
    swap("swap_relational", "<= >= < >", "<= < >= > < <= > >=")
    swap("swap_add_sub", "+ -", "+ - - +")
    swap("swap_and_or", "&& || & | ^", "&& || || && & | | & ^ |")
    drop_term()
    swap("flip_constant", "1'b0 1'b1 '0 '1", "1'b0 1'b1 1'b1 1'b0 '0 '1 '1 '0")
    off_by_one()
    swap_case_item()
    invert_operand()
  }
}
