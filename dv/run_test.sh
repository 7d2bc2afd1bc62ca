#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run_test.sh
# Runs one test seed and judges its log
# -----------------------------------------------------------------------------

set -uo pipefail

name=$1
seed=$2
test_dir=$3
run_dir=$4
shift 5

# An empty argument would link the repository into itself
for argument in "$name" "$seed" "$test_dir" "$run_dir"; do
    [ -n "$argument" ] || { echo "run_test.sh: empty argument" >&2; exit 2; }
done

root=$(pwd)
start=$(date +%s.%N)

# Fresh folder that sees the repository
rm -rf "$run_dir"
mkdir -p "$run_dir"
for entry in "$root"/*; do
    case ${entry##*/} in
        build) ;;
        *) ln -s "$entry" "$run_dir/${entry##*/}" ;;
    esac
done
cd "$run_dir"

# Simulate
reason=""
kind=""
if [ ! -f "$root/$test_dir/files.f" ]; then
    reason="$test_dir/files.f is missing"
else
    timeout --kill-after=10 "$TEST_TIMEOUT" "$@" > sim.log 2>&1 < /dev/null
    status=$?
    if [ $status -eq 124 ] || [ $status -eq 137 ]; then
        reason="timed out after ${TEST_TIMEOUT} s"
    elif [ $status -ne 0 ]; then
        reason="simulator exited $status"
        [ "$status" = "${SIM_ERROR_STATUS:-}" ] && kind=errors
    elif grep -qE -- "$SIM_FAIL_REGEX|FAIL" sim.log; then
        reason="log reports a failure"
        kind=errors
    elif ! grep -qE '^PASS([^[:alnum:]_]|$)' sim.log; then
        reason="log has no PASS line"
    fi
fi

# Optional decode step on what the test wrote
if [ -z "$reason" ] && [ -n "${TEST_CHECK:-}" ]; then
    if ! timeout --kill-after=10 "$TEST_TIMEOUT" bash -c "$TEST_CHECK" > check.log 2>&1 < /dev/null; then
        reason="check failed (check.log)"
        kind=check
    fi
fi

# Expected failure texts of this test and of this seed
expected=expected_failures.txt
if [ -r "$KNOWN_LIST" ]; then
    awk -F '\t' -v name="$name" -v run="$name-$seed" \
        '($1 == name || $1 == run) && $2 != "" { print $2 }' "$KNOWN_LIST" > "$expected"
fi

# A run fails as listed when it ends on errors that the test reported, at least
# one error line holds a listed text, and no error line lacks one.
known_failure() {
    local errors
    [ -s "$expected" ] || return 1
    case $kind in
        errors)
            errors=$(grep -E -- "$SIM_FAIL_REGEX" sim.log)
            [ -n "$errors" ] && ! grep -vF -f "$expected" <<< "$errors" > /dev/null
            ;;
        check)
            grep -qF -f "$expected" check.log
            ;;
        *)
            return 1
            ;;
    esac
}

# Verdict against the known-issues list
if [ ! -r "$KNOWN_LIST" ]; then
    verdict=FAIL
    reason="${reason:+$reason, }no list of known issues"
elif [ -s "$expected" ]; then
    if [ -z "$reason" ]; then
        verdict=XPASS
        reason="listed as a known issue but passed"
    elif known_failure; then
        verdict=XFAIL
    else
        verdict=FAIL
        reason="$reason, not the failure listed as a known issue ($expected)"
    fi
elif [ -z "$reason" ]; then
    verdict=PASS
else
    verdict=FAIL
fi

echo "$verdict" > result
elapsed=$(echo "$(date +%s.%N) $start" | awk '{ printf "%.1f", $1 - $2 }')
line=$(printf '%-36s seed %-6s %-5s %7s s' "$name" "$seed" "$verdict" "$elapsed")
[ -n "$reason" ] && line="$line  $reason ($run_dir)"
echo "$line"
