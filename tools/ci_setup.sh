#!/usr/bin/env bash
# checks that the flow's tools are present and installs the open ones that are missing
set -euo pipefail

missing=()
for package_tool in "g++:g++" "make:make" "python3:python3" "ccache:ccache"; do
  tool=${package_tool%%:*}
  package=${package_tool##*:}
  command -v "$tool" >/dev/null 2>&1 || missing+=("$package")
done
if [ ${#missing[@]} -gt 0 ]; then
  apt-get update -qq
  apt-get install -y -qq "${missing[@]}"
fi

# the simulator, synthesis and open lint tools come with the machine image
for tool in poppy gatesyn verilator slang; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "required tool not found: $tool"
    exit 1
  fi
done
poppy --version | head -n 1
gatesyn --version | head -n 1
verilator --version
slang --version | head -n 1
