# Run as awk -f dv/known_failures.awk dv/known_failures.txt <bench log>. Each output line is a
# kind and a text, separated by a tab:
#   entry   an entry of the list that cannot be read
#   known   a FAIL line whose every failure message names a check listed for its test
#   fail    any other FAIL line
#   why     a message of a listed test that names none of its checks, after its fail line
#   passed  a listed test that passed

# TEST OF A RESULT LINE
# The first word after PASS or FAIL, and the second too when the first is a build, as in the
# scheduler bench (FAIL small sched_age_cap: ...), which gives small.sched_age_cap. The scheduler's
# clock-gate run names its build large-icg.
function test_of(line, words, n, name) {
  n = split(line, words, /[ \t]+/)
  name = words[2]
  sub(/:$/, "", name)
  if ((name == "small" || name == "large" || name == "large-icg") && n >= 3) {
    sub(/:$/, "", words[3])
    name = name "." words[3]
    used = 2
  } else {
    used = 1
  }
  return name
}

# The text of a one-line result after its test, as the message when no indented lines follow.
function inline_message(line, i, rest) {
  rest = line
  sub(/^(PASS|FAIL)[ \t]+/, "", rest)
  for (i = 0; i < block_used; i++) sub(/^[^ \t]+[ \t]*/, "", rest)
  sub(/^:[ \t]*/, "", rest)
  return rest
}

# Index of the entry that lists a test, or 0. An entry without a build covers every build.
function entry_of(name, e) {
  for (e = 1; e <= entries; e++) {
    if (name == entry_name[e]) return e
    if (entry_name[e] !~ /\./ && substr(name, length(name) - length(entry_name[e])) == "." entry_name[e]) return e
  }
  return 0
}

function close_block(e, i, c, found, ok, shown) {
  if (block == "") return
  e = entry_of(block_test)
  if (messages == 0) message[++messages] = inline_message(block)
  ok = e > 0
  for (i = 1; i <= messages && e > 0; i++) {
    found = 0
    for (c = 1; c <= checks[e]; c++) if (index(message[i], check[e, c])) found = 1
    if (!found) {
      ok = 0
      unexpected[i] = 1
    }
  }
  print (ok ? "known" : "fail") "\t" substr(block, 1, 200)
  shown = 0
  for (i = 1; i <= messages && e > 0; i++) {
    if (unexpected[i] && shown++ < 5) print "why\t" substr(message[i], 1, 200)
    delete unexpected[i]
  }
  block = ""
  messages = 0
}

# THE LIST
# Each entry is a test, one or more checks in double quotes and the reason.
FILENAME == ARGV[1] {
  if ($0 ~ /^[ \t]*(#|$)/) next
  rest = $0
  name = $1
  sub(/^[ \t]*[^ \t]+[ \t]*/, "", rest)
  n = 0
  while (match(rest, /^"[^"]+"[ \t]*/)) {
    text = substr(rest, 2, RLENGTH - 1)
    sub(/"[ \t]*$/, "", text)
    check[entries + 1, ++n] = text
    rest = substr(rest, RLENGTH + 1)
  }
  if (n == 0 || rest == "") {
    print "entry\t" name ": needs at least one check in double quotes and a reason"
    next
  }
  entry_name[++entries] = name
  checks[entries] = n
  next
}

# THE LOG
# A FAIL line and the lines indented by four spaces right after it are one result, and those
# lines are its failure messages (the top-level benches print them so).
block != "" && /^    [^ ]/ {
  text = $0
  sub(/^ +/, "", text)
  message[++messages] = text
  next
}

{ close_block() }

/^FAIL / {
  block = $0
  block_test = test_of($0)
  block_used = used
  next
}

/^PASS / && entry_of(test_of($0)) { print "passed\t" test_of($0) }

END { close_block() }
