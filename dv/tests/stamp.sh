#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/../.."

# Prints a hash of the sources, the tools and the words given. A run is taken over from an
# earlier one only when both have the same stamp, so everything that can decide a verdict is
# hashed: every file of the design, testbench, model, scripts and tool settings, the simulators'
# and compilers' versions, and the Python packages that the model and the benches import. With
# --model only the model's sources and the Python packages are hashed, which is all that a
# vector folder depends on.
sources=(Makefile rtl dv include tools)
if [ "${1:-}" = --model ]; then
  sources=(dv/model)
  shift
fi

base() {
  find -H "${sources[@]}" -type f -not -path '*/__pycache__/*' -print0 |
    sort -z | xargs -0 sha256sum
  if [ "${sources[0]}" != dv/model ]; then
    simulator=$(sed -n 's/^SIM_TOOL[[:space:]]*:\?=[[:space:]]*//p' tools/tools.mk)
    for tool in verilator "${simulator:-missing}" "${CXX:-g++}"; do
      echo "$tool: $(command -v "$tool" || echo missing)"
      "$tool" --version 2>&1 || true
    done
    verilator -V 2>&1 || true
  fi
  python3 -c 'import importlib.metadata as m, sys
print(sys.executable, sys.version)
for name in ("numpy", "numba", "galois", "py3gpp", "llvmlite"):
    try:
        print(name, m.version(name))
    except m.PackageNotFoundError:
        print(name, "missing")'
}

base_hash=$(base | sha256sum | cut -d' ' -f1)
printf '%s\n' "$base_hash" "$@" | sha256sum | cut -d' ' -f1
