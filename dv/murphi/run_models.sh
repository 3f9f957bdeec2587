#!/bin/bash
# ============================================================================
# run_models.sh : check every Murphi model configuration
# ============================================================================

set -u
table=$1 out=$2
limit=${MODEL_TIME:-300}
models=$(dirname "$table")

# One configuration; expect is "pass" or text of the required error
check() {
  name=$1 model=$models/$2.m deadlock=$3 expect=$4
  shift 4
  dir=$out/$name
  mkdir -p "$dir"

  # Configuration
  cp "$model" "$dir/$name.m"
  for setting in "$@"; do
    sed -i -E "s/^(  ${setting%%=*} +: ).*;/\1${setting#*=};/" "$dir/$name.m"
    grep -Eq "^  ${setting%%=*} +: ${setting#*=};" "$dir/$name.m" ||
      { echo "FAIL $name: no constant ${setting%%=*}"; return 1; }
  done

  # Verifier
  rumur --deadlock-detection "$deadlock" --pack-state off \
    --output "$dir/$name.c" "$dir/$name.m" > "$dir/rumur.log" 2>&1 ||
    { echo "FAIL $name: model does not compile"; return 1; }
  cc -O2 -mcx16 -o "$dir/$name" "$dir/$name.c" -lpthread > "$dir/cc.log" 2>&1 ||
    { echo "FAIL $name: verifier does not compile"; return 1; }

  # Run
  start=$(date +%s)
  timeout "$limit" "$dir/$name" > "$dir/$name.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$dir/$name.log" | tail -1)
  found=$(grep -A2 'error trace for' "$dir/$name.log" | sed -n 3p | sed 's/^[[:space:]]*//')

  # Verdict
  if [ $status -eq 124 ]; then
    echo "FAIL $name: no verdict within $limit s"; return 1
  elif [ -z "$states" ]; then
    echo "FAIL $name: incomplete run (exit $status)"; return 1
  elif [ "$expect" = pass ]; then
    if [ $status -eq 0 ] && grep -q 'No error found' "$dir/$name.log"; then
      echo "PASS $name: $states in $seconds s"; return 0
    fi
    echo "FAIL $name: $found ($states)"; return 1
  elif [ $status -ne 0 ] && grep -A2 'error trace for' "$dir/$name.log" | grep -qF "$expect"; then
    echo "PASS $name: fails as required, $found ($states)"; return 0
  fi
  echo "FAIL $name: expected \"$expect\", got \"${found:-no error}\" ($states)"
  return 1
}

fail=0
while IFS=$'\t' read -r name model deadlock expect settings; do
  case "$name" in ''|'#'*) continue ;; esac
  # shellcheck disable=SC2086
  check "$name" "$model" "$deadlock" "$expect" $settings < /dev/null || fail=1
done < "$table"
exit $fail
