#!/usr/bin/env bash
# Fail when a tool that the flow calls is missing
set -euo pipefail
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "tools: $tool is missing"; exit 1; }
done
