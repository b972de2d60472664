#!/bin/bash
# usage: scripts/mutant_draw.sh [--kind data|control] RTL_FILE... COUNT
# Appends deliberate one-line faults to dv/mutants/mutants.tsv, for the tests
# to catch. They are only ever applied to a copy of the tree.
set -eu
want=any
if [ "${1:-}" = --kind ]; then
  want=$2
  shift 2
fi
count=${*: -1}
files=("${@:1:$#-1}")
table=dv/mutants/mutants.tsv

# operators, tried in this order
ops=(
  's/==/!=/'
  's/!=/==/'
  's/&&/||/'
  's/\|\|/\&\&/'
  's/ < / <= /'
  's/ >= / > /'
  "s/\\+ 1'b1/+ 2'd2/"
  "s/- 1'b1/- 2'd2/"
  "s/\\+ 1([^0-9'])/+ 2\\1/"
  "s/1'b1/1'b0/"
  "s/1'b0/1'b1/"
  's/~//'
  's/!([^=])/\1/'
  's/^((end else )?if )\((.*)\)( begin)?$/\1(!(\3))\4/'
  's/ & / | /'
)

if [ ! -f "$table" ]; then
  {
    echo "# deliberate one-line RTL faults, applied only to copies of the tree by scripts/mutant_run.sh"
    printf 'id\tfile\tline\tkind\told\tnew\ttest\n'
  } >"$table"
fi
last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}' "$table")

# lines with logic: no blanks, comments, declarations or assertion blocks
candidates() {
  awk -v OFS='\t' '
    FNR == 1 { skip = 0 }
    /^[ \t]*`ifndef SYNTHESIS/ { skip = 1 }
    skip { if ($0 ~ /^[ \t]*`endif/) skip = 0; next }
    /\t/ { next }
    {
      text = $0
      sub(/^[ ]+/, "", text)
      sub(/[ ]+$/, "", text)
    }
    text == "" || text ~ /^(\/\/|\/\*|\*)/ { next }
    text ~ /^(module|endmodule|package|endpackage|import|input|output|inout|logic|wire|reg|bit|int|integer|parameter|localparam|typedef|genvar|function|endfunction|task|endtask)([ \t;(#[]|$)/ { next }
    text ~ /assert|assume|cover|property|\$error|\$fatal|\$display/ { next }
    { print FILENAME, FNR, text }
  ' "$@"
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:ocn-mutants -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# A data line assigns a value other than a flag, handshake, enable or state,
# with no boolean or compare operator outside a select, and outside any
# condition.
kind_of() {
  local target value
  case $1 in
    if\ * | else* | end\ * | case* | for\ * | while* | begin* | end | endcase) echo control && return ;;
  esac
  target=$(printf '%s\n' "$1" | sed -nE 's/^(assign +)?([A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*(\.[A-Za-z0-9_]+)*) *(<=|=)[^=].*/\2/p')
  if [ -z "$target" ] || printf '%s\n' "$1" | grep -qE "&&|\|\||(<=|=) *(1'b[01]|'[01]|[01]) *;" ||
    printf '%s\n' "$target" |
    grep -qiE 'valid|ready|_en($|_|\[)|^en_|state|busy|pend|push|pop|fire|stall|adv|take|req|ack|rst|clear|flush|grant|sel|done|start|full|empty|kill|free|_end|gap'; then
    echo control
    return
  fi
  value=${1#*=}
  if [[ $value != *\?* ]] && printf '%s\n' "$value" | grep -qE '==|!=|[<>]|^ *!'; then
    echo control
  else
    echo data
  fi
}

drawn=0
while IFS=$'\t' read -r file line text; do
  [ "$drawn" -lt "$count" ] || break
  awk -F'\t' -v f="$file" -v l="$line" '$2 == f && $3 == l {found = 1} END {exit !found}' "$table" && continue

  # mutate the code, never a trailing comment
  code=${text%%//*}
  comment=${text:${#code}}
  applicable=()
  for op in "${ops[@]}"; do
    mutated=$(printf '%s\n' "$code" | sed -E "$op")
    [ "$mutated" != "$code" ] && applicable+=("$mutated")
  done
  [ ${#applicable[@]} -gt 0 ] || continue
  new=${applicable[$((line % ${#applicable[@]}))]}$comment

  kind=$(kind_of "$code")
  [ "$want" = any ] || [ "$kind" = "$want" ] || continue
  last=$((last + 1))
  printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t\n' "$last" "$file" "$line" "$kind" "$text" "$new" >>"$table"
  drawn=$((drawn + 1))
done < <(candidates "${files[@]}" | shuf --random-source=<(random_source))
echo "drew $drawn lines into $table"
