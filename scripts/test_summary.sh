#!/usr/bin/env bash
set -u

passed=0
failed=0
known=0

for name in "$@"; do
  status=$(cat "build/tests/$name.result" 2>/dev/null || echo MISSING)
  case $status in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    FAIL) failed=$((failed + 1)) ;;
    *)
      echo "FAIL  $name (no result)"
      failed=$((failed + 1))
      ;;
  esac
done

if [[ $known -gt 0 ]]; then
  echo "$known known issues"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
