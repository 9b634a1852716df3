#!/usr/bin/env bash
# Print the versions of the tools the flow uses
for tool in poppy gatesyn laypnr eqcheck; do
  printf '%-8s ' "$tool"
  "$tool" --version 2>&1 | head -n 1 || echo "not installed"
done
