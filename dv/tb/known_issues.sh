# Known issues of the top-level suite
#
# Sourced by dv/tb/run_top.sh and dv/run_tests.sh from the repository root.
# Each entry of dv/tb/known_issues.txt is one line:
#
#   NAME[@SEED] "PATTERN" REASON
#
# PATTERN is an extended regular expression matched against the message of
# the testbench's verdict line (the text after "FAIL NAME: ", which ends with
# the error count). Blank lines and lines starting with # are skipped.

known_issue_file=dv/tb/known_issues.txt
declare -A known_patterns=()
declare -A known_reasons=()

# Read the list, print every line that does not parse, and fail if there is one
read_known_issues() {
  local line number=0 problems=0 name pattern reason status
  local entry='^([a-z0-9_]+(@[0-9]+)?) +"([^"]+)" +([^ ].*)$'
  known_patterns=()
  known_reasons=()
  if [ ! -f "$known_issue_file" ]; then
    echo "known issues: FAIL, $known_issue_file is missing"
    return 1
  fi
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    if ! [[ $line =~ $entry ]]; then
      echo "known issues: FAIL, $known_issue_file line $number does not parse: $line"
      problems=$((problems + 1))
      continue
    fi
    name=${BASH_REMATCH[1]}
    pattern=${BASH_REMATCH[3]}
    reason=${BASH_REMATCH[4]}
    # Check the pattern compiles, status 2 being a bad expression
    status=0
    [[ "" =~ $pattern ]] || status=$?
    if [ "$status" -eq 2 ]; then
      echo "known issues: FAIL, $known_issue_file line $number has a bad pattern: $pattern"
      problems=$((problems + 1))
    elif [ -n "${known_patterns[$name]+set}" ]; then
      echo "known issues: FAIL, $known_issue_file line $number lists $name again"
      problems=$((problems + 1))
    else
      known_patterns[$name]=$pattern
      known_reasons[$name]=$reason
    fi
  done <"$known_issue_file"
  [ "$problems" -eq 0 ]
}

# Print the entry that lists a run, NAME@SEED before NAME, or nothing
known_issue_entry() {
  local run=$1
  if [ -n "${known_patterns[$run]+set}" ]; then
    echo "$run"
  elif [ -n "${known_patterns[${run%@*}]+set}" ]; then
    echo "${run%@*}"
  fi
}

# Succeed when a run is listed and its testbench failed with the listed message
known_issue_matches() {
  local run=$1 kind=$2 message=$3 entry
  entry=$(known_issue_entry "$run")
  [ -n "$entry" ] && [ "$kind" = test ] && [[ $message =~ ${known_patterns[$entry]} ]]
}

# Read the result file of a run into result_verdict, result_seconds, result_kind
# and result_message, all empty when the file is missing
read_result() {
  result_verdict=""
  result_seconds=""
  result_kind=""
  result_message=""
  [ -f "$1" ] || return 1
  IFS='|' read -r result_verdict result_seconds result_kind result_message <"$1"
}
