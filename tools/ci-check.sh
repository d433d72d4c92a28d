# proprietary flow tools the test command calls
for tool in gatesyn poppy; do
  if ! command -v "$tool" >/dev/null; then
    echo "ci: required tool '$tool' not found" >&2
    exit 1
  fi
done
