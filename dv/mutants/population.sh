#!/usr/bin/env bash
# The mutant campaign's population: every line of the RTL (rtl/**/*.sv, *.svh) that holds logic,
# printed as file<TAB>line<TAB>class<TAB>text, in file order. A line holds logic when, with its
# comments removed, it is not blank and not: inside an `ifndef SYNTHESIS block (the assertions),
# a module header or port list (from `module` to its `);`), a typedef body, a declaration
# (a keyword such as logic, localparam, input, genvar, function, always_ff, or a type name
# followed by names only), an instance's parameter or named port connection, a line of
# begin/end/else/endcase keywords and labels only, a generate condition (begin : g_...), a for
# loop header, an assignment to an unused-signal sink (unused_*), an assertion, or an
# elaboration message ($error, $fatal).
# class: control for a condition (if, else if, case), a case item without an assignment, or an
# assignment to a signal whose name has a control word (valid, ready, req, ack, enables, write
# and byte strobes, selects and indices, state, pointers and counters, errors, privilege and
# interrupt-enable bits: the list below); datapath for any other assignment; a continuation
# line is control when it holds a logical or comparison operator, datapath otherwise.
# Usage: dv/mutants/population.sh   (from the repository root)
set -euo pipefail
git ls-files 'rtl/*.sv' 'rtl/*.svh' | LC_ALL=C sort | xargs awk '
  FNR == 1 { syn = 0; hdr = 0; tdef = 0; blk = 0 }
  {
    l = $0
    if (blk) { if (sub(/.*\*\//, "", l)) blk = 0; else next }
    gsub(/\/\*[^*]*\*\//, "", l)
    if (sub(/\/\*.*/, "", l)) blk = 1
    sub(/\/\/.*/, "", l)
  }
  syn { if (l ~ /^[ \t]*`if/) syn++; if (l ~ /^[ \t]*`endif/) syn--; next }
  l ~ /^[ \t]*`ifndef[ \t]+SYNTHESIS/ { syn = 1; next }
  hdr { if (l ~ /\)[ \t]*;[ \t]*$/) hdr = 0; next }
  l ~ /^[ \t]*module[ \t]/ { if (l !~ /\)[ \t]*;[ \t]*$/) hdr = 1; next }
  tdef { if (l ~ /}/) tdef = 0; next }
  l ~ /^[ \t]*typedef/ { if (l ~ /{/ && l !~ /}/) tdef = 1; next }
  l ~ /^[ \t]*$/ { next }
  l ~ /^[ \t]*(logic|wire|reg|bit|int|integer|byte|localparam|parameter|input|output|inout|genvar|import|package|endpackage|module|endmodule|function|endfunction|task|endtask|always_ff|always_comb|always_latch|always|initial|final|automatic)([ \t\[(;]|$)/ { next }
  l ~ /^[ \t]*`/ { next }
  l ~ /^[ \t]*((end|begin|else|endcase|endgenerate|generate|fork|join)([ \t]*:[ \t]*[A-Za-z_][A-Za-z0-9_]*)?[ \t]*)+$/ { next }
  l ~ /begin[ \t]*:[ \t]*g_|^[ \t]*for[ \t]*\(/ { next }
  l ~ /^[ \t]*(assign[ \t]+)?unused[A-Za-z0-9_]*[ \t]*=/ { next }
  l ~ /(^|[^A-Za-z0-9_])(assert|assume|cover)([^A-Za-z0-9_]|$)|\$(error|fatal|info|warning|display)/ { next }
  l ~ /^[ \t]*[.)]|#\([ \t]*$|^[ \t]*[A-Za-z_][A-Za-z0-9_:]*[ \t]+#[ \t]*\(|^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]+[A-Za-z_][A-Za-z0-9_]*[ \t]*\([ \t]*$/ { next }
  l ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_]*(::[A-Za-z_][A-Za-z0-9_]*)?([ \t]*\[[^]]*\])*[ \t]+[A-Za-z_][A-Za-z0-9_]*([ \t]*\[[^]]*\])*([ \t]*,[ \t]*[A-Za-z_][A-Za-z0-9_]*([ \t]*\[[^]]*\])*)*[ \t]*[;,]?[ \t]*$/ && l !~ /^[ \t]*(return|else)[ \t]/ { next }
  {
    t = l
    sub(/^[ \t]*(end[ \t]+)?/, "", t)
    cls = ""
    if (t ~ /^(else[ \t]+)?if[ \t]*\(|^(unique0?|priority)?[ \t]*case[zx]?[ \t]*\(/) cls = "control"
    else if (match(t, /^[A-Za-z_][A-Za-z0-9_.\[\]:+ -]*[ \t]*(<=|=)[^=]/) || \
             match(t, /^assign[ \t]+[A-Za-z_][A-Za-z0-9_.\[\]:+ -]*[ \t]*=[^=]/) || \
             match(t, /:[ \t]*[A-Za-z_][A-Za-z0-9_.\[\]:+ -]*[ \t]*(<=|=)[^=]/)) {
      lhs = substr(t, RSTART, RLENGTH)
      sub(/^assign[ \t]+/, "", lhs)
      sub(/^[^:]*:[ \t]*/, "", lhs)
      sub(/[ \t]*(<=|=).*/, "", lhs)
      gsub(/\[[^]]*\]/, "", lhs)
      sub(/.*\./, "", lhs)
      lhs = tolower(lhs)
      sub(/_[qdion]$/, "", lhs)
      if (lhs ~ /(^|_)(data|rdata|wdata|addr|address|id|pc|val|value|line|tag|result|word|cause|syndrome|instr|bits|res|sum|operand|op[ab]|link|target|base|limit|info|src)[0-9]*$/) cls = "datapath"
      else cls = (lhs ~ /(^|_)(valid|vld|ready|rdy|req|ack|en|ena|enable|we|wr|rd|re|sel|state|st|busy|pend|pending|err|error|fault|hit|miss|flush|stall|kill|grant|gnt|done|full|empty|ptr|cnt|count|idx|mask|lock|locked|irq|trap|halt|fire|take|taken|start|stop|last|first|mode|prio|go|clr|set|hold|wait|retry|replay|abort|exc|nmi|mie|mpie|mpp|match|active|dirty|strb|be|inv|clean|issue|cond|redirect|mispredict|head|tail|ovf|overflow|timeout|tmo|alloc|free|evict|refill|lru|way|step|priv)([0-9]*)(_|$)/) ? "control" : "datapath"
    } else if (t ~ /^[A-Za-z0-9_:'"'"']+([ \t]*,[ \t]*[A-Za-z0-9_:'"'"']+)*[ \t]*:[^:]/) {
      cls = (t ~ /,[ \t]*$/) ? "datapath" : "control"
    }
    else cls = (t ~ /&&|\|\||==|!=|[^<>=!]<[^<=]|[^>=]>[^>=]|^!|[ (]!/) ? "control" : "datapath"
    print FILENAME "\t" FNR "\t" cls "\t" $0
  }'
