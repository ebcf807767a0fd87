#!/bin/sh
# ============================================================================
# run.sh : check the Murphi models with rumur
# ============================================================================

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_ROOT:-build}
case "$build" in
  /*) out="$build/murphi" ;;
  *) out="$root/$build/murphi" ;;
esac
mkdir -p "$out"
status=0

for model in arb seq; do
  log="$out/$model.log"
  if command -v rumur > /dev/null \
    && rumur --deadlock-detection stuck --threads 2 -o "$out/$model.c" \
         "$root/dv/murphi/$model.m" > "$log" 2>&1 \
    && cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread >> "$log" 2>&1 \
    && timeout 600 "$out/$model" >> "$log" 2>&1 \
    && grep -q "No error found" "$log"; then
    echo "PASS model-$model"
  else
    echo "FAIL model-$model (log in $out/$model.log)"
    status=1
  fi
done

exit $status
